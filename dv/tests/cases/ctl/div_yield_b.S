// =============================================================================
// div_yield_b.S : a divide as the first instruction after each switch
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s11, data
  li    a0, -7777777
  li    a1, 31
  li    t0, 4
  YIELD
1:
  divu  a2, a0, a1
  mv    a5, a2
  YIELD
  remu  a3, a0, a1
  sw    a3, 4(s11)
  sw    a5, 0(s11)
  YIELD
  addi  a0, a0, 5
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
