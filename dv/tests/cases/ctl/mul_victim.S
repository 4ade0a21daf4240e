// =============================================================================
// mul_victim.S : dependent multiplies and bank accesses until aborted
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  li    s1, 0x80000
  li    a1, 0x7654321
  li    a3, 0x3f
  li    t0, 1000
1:
  mul   a2, a1, a3
  mul   a1, a2, a3
  lw    a4, 0(s1)
  mulh  a3, a4, a1
  sw    a3, 0(s1)
  mul   a2, a3, a2
  YIELD
  mul   a1, a2, a1
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION
