#include "sav_test.h"

// Self-modifying code. Each round copies three versions of a small function into smc_buf,
// runs fence.i after each copy and calls the new code several times. The second version
// starts with a 16-bit jump and the third with a 32-bit instruction over the same parcels,
// so the BTB entry trained on the jump ends inside the new instruction.

  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  li s0, 3
  call run_buffer

round:
  la a1, template_one
  li a2, 4
  call copy_code
  fence.i
  call run_buffer

  la a1, template_two
  li a2, 10
  call copy_code
  fence.i
  call run_buffer

  la a1, template_three
  li a2, 8
  call copy_code
  fence.i
  call run_buffer

  addi s0, s0, -1
  bnez s0, round
  TEST_PASS

// COPY A2 BYTES FROM A1 TO THE BUFFER (TEMPLATE SIZES 4, 10 AND 8)
copy_code:
  la a3, smc_buf
1:
  lhu t0, 0(a1)
  sh t0, 0(a3)
  addi a1, a1, 2
  addi a3, a3, 2
  addi a2, a2, -2
  bnez a2, 1b
  ret

// CALL THE BUFFER FOUR TIMES
run_buffer:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 4
1:
  call smc_buf
  add s2, s2, a0
  addi s1, s1, -1
  bnez s1, 1b
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

// TEMPLATES, NEVER EXECUTED IN PLACE
  .balign 64
template_one:
  c.li a0, 1
  c.jr ra


  .balign 64
template_two:
  c.j 1f
  c.nop
  c.nop
1:
  c.li a0, 2
  c.jr ra


  .balign 64
template_three:
  .insn i 0x13, 0, a0, zero, 3
  c.addi a0, 1
  c.jr ra


  .section .text.smc, "ax", @progbits
  .balign 4096
smc_buf:
  c.li a0, 0
  c.jr ra
  .skip 62

  .section .bss
  .balign 16
stack:
  .skip 1024
stack_top:

TEST_DATA
