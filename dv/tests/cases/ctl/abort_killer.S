// =============================================================================
// abort_killer.S : abort of another context's group after a few turns
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a1, 0
  li    t0, 7
1:
  YIELD
  addi  a1, a1, 5
  sw    a1, 0(s0)
  addi  t0, t0, -1
  bnez  t0, 1b
  li    a0, 1
  ABORT(a0)
  li    t0, 5
2:
  YIELD
  addi  a1, a1, 3
  sw    a1, 4(s0)
  addi  t0, t0, -1
  bnez  t0, 2b
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
