#include "sav_test.h"

// Branch kernels for direction prediction: an insertion sort of pseudo-random words, a loop
// of fixed trip count around a data-dependent branch, a branch that repeats one taken about
// 120 conditionals earlier, and binary searches.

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
  li s1, 0x1234abcd
  li s4, 0xd0000001

  li s0, 3
sort_rounds:
  call fill
  call sort
  call search
  addi s0, s0, -1
  bnez s0, sort_rounds

  call fixed_loops
  call echo
  TEST_PASS

// FILL THE ARRAY WITH LFSR WORDS
fill:
  la a0, array
  li a1, 64
1:
  LFSR_STEP
  andi t0, s1, 1023
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, -1
  bnez a1, 1b
  ret

// INSERTION SORT
sort:
  la a0, array
  li a1, 1
  li a2, 64
1:
  slli t0, a1, 2
  add t0, a0, t0
  lw t1, 0(t0)
  mv t2, a1
2:
  beqz t2, 3f
  lw t3, -4(t0)
  bge t1, t3, 3f
  sw t3, 0(t0)
  addi t0, t0, -4
  addi t2, t2, -1
  j 2b
3:
  sw t1, 0(t0)
  addi a1, a1, 1
  blt a1, a2, 1b
  ret

// BINARY SEARCH OF 32 LFSR KEYS
search:
  li a3, 32
1:
  LFSR_STEP
  andi a4, s1, 1023
  la a0, array
  li a1, 0
  li a2, 63
2:
  bgt a1, a2, 4f
  add t0, a1, a2
  srli t0, t0, 1
  slli t1, t0, 2
  add t1, a0, t1
  lw t2, 0(t1)
  beq t2, a4, 4f
  blt t2, a4, 3f
  addi a2, t0, -1
  j 2b
3:
  addi a1, t0, 1
  j 2b
4:
  addi a3, a3, -1
  bnez a3, 1b
  ret

// 40 OUTER ITERATIONS OF AN INNER LOOP OF 37 WITH AN LFSR BRANCH
fixed_loops:
  li a0, 40
1:
  li a1, 37
2:
  LFSR_STEP
  andi a3, s1, 3
  c.beqz a3, 3f
  addi a2, a2, 1
3:
  addi a1, a1, -1
  bnez a1, 2b
  addi a0, a0, -1
  bnez a0, 1b
  ret

// A RANDOM BRANCH, 120 ITERATIONS OF A COUNTED LOOP, THEN A BRANCH ON THE SAME BIT
echo:
  li a0, 100
1:
  LFSR_STEP
  andi a5, s1, 1
  beqz a5, 2f
  addi a2, a2, 1
2:
  li a1, 120
3:
  addi a1, a1, -1
  bnez a1, 3b
  beqz a5, 4f
  addi a2, a2, 3
4:
  addi a0, a0, -1
  bnez a0, 1b
  ret

  .section .data
  .balign 8
array:
  .skip 256
  .balign 16
  .skip 512
stack_top:

TEST_DATA
