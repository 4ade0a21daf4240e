// =============================================================================
// div_yield_a.S : a divide whose quotient returns after the context left
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s11, data
  li    a0, 1000003
  li    a1, 97
  li    t0, 4
1:
  div   a2, a0, a1
  YIELD
  rem   a3, a0, a1
  YIELD
  add   a4, a2, a3
  sw    a4, 0(s11)
  addi  a0, a0, 17
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
