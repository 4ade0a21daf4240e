// =============================================================================
// starve_b.S : one divide that must get the divider while the other divides
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a3, 987654321
  li    a4, 13
  YIELD
  YIELD
  divu  a5, a3, a4
  sw    a5, 0(s0)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
