#include "sav_test.h"

// Straight-line code run three times, with a fence.i between passes, so later passes
// start from an empty cache and a trained BTB. In the first region every 32-bit instruction starts
// at 2 mod 4, so one straddles every 32-byte, 64-byte and page boundary. The second region
// mixes 16-bit and 32-bit instructions. The lui instructions are written with .insn so that
// the assembler keeps them 32 bits wide, and every one carries its own immediate, so a chunk
// delivered from a wrong address shows up as wrong bits.

  .section .text.init
  .globl _start
_start:
  li s0, 3
  j straight

  .balign 4096
straight:
  c.nop
  .set k, 1
  .rept 2100
  .insn u 0x37, t1, k
  .set k, k + 1
  .endr
  c.nop

  .rept 500
  c.addi a1, 1
  .insn u 0x37, t2, k
  .set k, k + 1
  .insn u 0x37, t3, k
  .set k, k + 1
  c.addi a2, 1
  c.addi a2, 1
  .insn u 0x37, t4, k
  .set k, k + 1
  .endr

  addi s0, s0, -1
  beqz s0, done
  fence.i
  j straight

done:
  TEST_PASS

TEST_DATA
