// =============================================================================
// yield_a.S : arithmetic and stores with yields between them
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s11, data
  li    a0, 1
  li    a1, 0
  li    t0, 12
1:
  add   a1, a1, a0
  slli  a0, a0, 1
  YIELD
  sw    a1, 0(s11)
  lw    a2, 0(s11)
  addi  t0, t0, -1
  c.nop
  YIELD
  add   a3, a2, a1
  bnez  t0, 1b
  sw    a3, 4(s11)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
