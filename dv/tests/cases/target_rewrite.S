#include "sav_test.h"

// A compressed jump at smc_target is called until the BTB holds its block, then the program
// stores a 32-bit addi over the jump and the first c.nop, runs fence.i and calls it again.
// The trained entry now ends inside the addi.

  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  li s0, 6
1:
  call smc_target
  addi s0, s0, -1
  bnez s0, 1b

  // addi a0, a0, 5
  la t0, smc_target
  li t1, 0x00550513
  sw t1, 0(t0)
  fence.i

  li s0, 4
2:
  call smc_target
  addi s0, s0, -1
  bnez s0, 2b
  li t2, 20
  bne a0, t2, 3f
  TEST_PASS
3:
  j 3b

  .section .text.smc, "ax", @progbits
  .balign 4096
  .globl smc_target
smc_target:
  c.j 1f
  c.nop
  c.nop
1:
  c.jr ra

TEST_DATA
  .section .bss
  .balign 16
  .skip 1024
stack_top:
