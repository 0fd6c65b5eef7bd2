#include "sav_test.h"

  .section .text.init
  .globl _start
_start:
  li s0, 3000
  j loop

  .balign 64
loop:
  c.addi s0, -1
loop_branch:
  c.bnez s0, loop

  TEST_PASS

TEST_DATA
