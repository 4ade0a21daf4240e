// =============================================================================
// yield_c.S : loads and multiplies with yields right after them
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s11, table
  li    t0, 6
  li    s0, 0
1:
  lw    a0, 0(s11)
  YIELD
  mul   a1, a0, a0
  YIELD
  add   s0, s0, a1
  addi  s11, s11, 4
  addi  t0, t0, -1
  bnez  t0, 1b
  la    s11, table
  sw    s0, 24(s11)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
table:
  .word 3, -5, 7, 11, -13, 17
  .space 8
