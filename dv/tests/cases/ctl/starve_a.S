// =============================================================================
// starve_a.S : a context that divides at every turn
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 123456789
  li    a1, 7
  li    t0, 30
1:
  div   a2, a0, a1
  YIELD
  addi  a0, a0, 3
  sw    a2, 0(s0)
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
