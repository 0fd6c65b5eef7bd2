#include "sav_test.h"

// Loop, branch and call heavy code over many lines and pages: direct calls and tail calls,
// returns through x1 and x5, indirect calls through a table, a jump table, recursion deeper
// than the RAS, and conditional branches in 16-bit and 32-bit forms whose outcomes follow
// an LFSR in s1.

#define LFSR_STEP      \
  andi t6, s1, 1;      \
  srli s1, s1, 1;      \
  neg t6, t6;          \
  and t6, t6, s4;      \
  xor s1, s1, t6

  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  li s0, 12
  li s1, 0x2468ace1
  li s4, 0xd0000001

outer:
  call leaf_a
  call loop_b
  call cross_page
  jal t0, leaf_t0
  call chain_c

  la s2, func_table
  li s3, 6
call_table:
  ld a5, 0(s2)
  jalr a5
  addi s2, s2, 8
  addi s3, s3, -1
  bnez s3, call_table

  li a0, 40
  call recurse

  LFSR_STEP
  andi t1, s1, 7
  slli t1, t1, 3
  la t2, jump_table
  add t2, t2, t1
  ld t2, 0(t2)
  jr t2
switch_done:

  addi s0, s0, -1
  beqz s0, finish
  j outer
finish:
  TEST_PASS

// SWITCH CASES
  .section .text.cases, "ax", @progbits
  .balign 4096
  .skip 120
case0:
  addi a3, a3, 1
  j switch_done
case1:
  addi a3, a3, 2
  j switch_done
  .skip 300
case2:
  addi a3, a3, 3
  beq a3, zero, case1
  j switch_done
case3:
  c.addi a3, 4
  j switch_done
  .skip 1000
case4:
  li t3, 5
  bltu a3, t3, case3
  j switch_done
case5:
  addi a3, a3, -1
  j switch_done
  .skip 700
case6:
  addi a3, a3, 7
  j switch_done
case7:
  addi a3, a3, 8
  j switch_done

// LEAF WITH A 16-BIT LOOP
  .section .text.a, "ax", @progbits
  .balign 4096
  .skip 2010
leaf_a:
  li a0, 6
1:
  LFSR_STEP
  andi a1, s1, 1
  beqz a1, 2f
  addi a2, a2, 1
2:
  addi a0, a0, -1
  bnez a0, 1b
  ret

// NESTED LOOPS WITH 32-BIT BRANCHES
  .section .text.b, "ax", @progbits
  .balign 4096
  .skip 3000
loop_b:
  addi sp, sp, -16
  sd ra, 8(sp)
  li t2, 4
1:
  li t3, 3
2:
  LFSR_STEP
  andi t4, s1, 3
  bne t4, zero, 3f
  addi t5, t5, 1
3:
  addi t3, t3, -1
  bne t3, zero, 2b
  call leaf_a
  addi t2, t2, -1
  blt zero, t2, 1b
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

// A FUNCTION RUNNING INTO THE NEXT PAGE, WITH A 32-BIT RETURN
  .section .text.cross, "ax", @progbits
  .balign 4096
  .skip 4064
cross_page:
  li t3, 3
1:
  .insn i 0x13, 0, a4, a4, 1
  .insn i 0x13, 0, a4, a4, 2
  .insn i 0x13, 0, a4, a4, 3
  .insn i 0x13, 0, a4, a4, 4
  .insn i 0x13, 0, a4, a4, 5
  c.addi a4, 1
  .insn i 0x13, 0, a4, a4, 6
  .insn i 0x13, 0, a4, a4, 7
  .insn i 0x13, 0, a4, a4, 8
  addi t3, t3, -1
  bne t3, zero, 1b
  .insn i 0x67, 0, zero, ra, 0

// RETURN THROUGH X5
  .section .text.t0, "ax", @progbits
  .balign 4096
  .skip 500
leaf_t0:
  addi a5, a5, 1
  LFSR_STEP
  andi t3, s1, 1
  beqz t3, 1f
  addi a5, a5, 2
1:
  jr t0

// CALL CHAIN WITH A TAIL CALL
  .section .text.c, "ax", @progbits
  .balign 4096
  .skip 64
chain_c:
  addi sp, sp, -16
  sd ra, 8(sp)
  call chain_d
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
  .skip 1500
chain_d:
  addi a6, a6, 1
  tail chain_e
  .skip 900
chain_e:
  addi a6, a6, 2
  ret

// TABLE TARGETS
  .section .text.f, "ax", @progbits
  .balign 4096
  .skip 256
table_f0:
  addi a7, a7, 1
  ret
  .skip 400
table_f1:
  LFSR_STEP
  andi t3, s1, 1
  bnez t3, 1f
  addi a7, a7, 3
1:
  ret
  .skip 1200
table_f2:
  addi sp, sp, -16
  sd ra, 8(sp)
  call leaf_a
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
  .balign 4096
  .skip 30
table_f3:
  addi a7, a7, 5
  j table_f3_tail
  .skip 2000
table_f3_tail:
  addi a7, a7, 6
  ret

// RECURSION DEEPER THAN THE RAS
  .section .text.r, "ax", @progbits
  .balign 4096
  .skip 3500
recurse:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 1f
  call recurse
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .section .rodata
  .balign 8
func_table:
  .dword table_f0, table_f1, table_f2, table_f3, table_f1, table_f0
jump_table:
  .dword case0, case1, case2, case3, case4, case5, case6, case7

  .section .bss
  .balign 16
stack:
  .skip 4096
stack_top:

TEST_DATA
