#include "sav_test.h"

// Indirect jumps between blocks whose every start falls on one BTB set at 1,024 entries, so
// walks and commits keep meeting on that set. With S = 8 the set is start[8:1] XOR
// start[16:9]. Block r sits in the r-th 512-byte region after 0x80000000, at the one offset
// of that region that gives CHAIN_SET, laid out from the section start, which the linker
// script places at 0x80000000.
//
// Each block jumps through a table to the next block of the visit order. Pass p visits the
// blocks with its own stride, so a block never jumps to the target of its previous visit and
// every commit of a block trains its BTB entry with a new target. The jump after each
// indirect jump is only reached on a wrong path. Every instruction is 32 bits, and the bytes
// between blocks are zero.

#define CHAIN_SET 0x5a
#define CHAIN_BLOCKS 24
#define BLOCK_OFFSET(r) ((r) * 512 + 2 * (CHAIN_SET ^ ((r) & 255)))
#define BLOCK(r) (chain_base + BLOCK_OFFSET((r) % CHAIN_BLOCKS))

  .option norvc
  .section .text.init
  .globl _start
_start:
  la a0, visit_targets
  j BLOCK(0)

  .set chain_base, _start
  .set block, 0
  .rept CHAIN_BLOCKS
  .org BLOCK_OFFSET(block)
  ld t1, 0(a0)
  addi a0, a0, 8
  jr t1
  j BLOCK(block + 1)
  .set block, block + 1
  .endr

  .org BLOCK_OFFSET(CHAIN_BLOCKS)
chain_exit:
  TEST_PASS

  // Walks read up to four lines, so the lines after the code hold zeros as well.
  .skip 512

  TEST_DATA

  // VISIT ORDER
  // Target of every visit: pass p visits block k * stride mod CHAIN_BLOCKS in step k, and
  // the last step leads to the exit.
  .section .data
  .balign 8
visit_targets:
  .irp stride, 1, 5, 7, 11, 13, 17, 19, 23
  .set step, 1
  .rept CHAIN_BLOCKS
  .dword BLOCK(step * \stride)
  .set step, step + 1
  .endr
  .endr
  .dword chain_exit
