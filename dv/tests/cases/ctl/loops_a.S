// =============================================================================
// loops_a.S : nested hardware loops, yields and divides at loop ends
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 0
  li    a2, 5

  // Keep the divider busy while the other context reaches its loop end
  li    t1, 3
  li    a5, 99999
  LOOP_BEGIN(0, 6, busy_last, busy_first)
  divu  a7, a5, t1
  addi  a5, a5, 1
busy_last:
  YIELD
  LOOP_END(0, busy_first)
  sw    a7, 20(s0)

  // Outer loop of 4, inner loop of 5 ending on a yield
  li    t0, 4
  LOOP_BEGIN(0, 5, outer_last, outer_first)
  li    a1, 5
  LOOP_BEGIN(1, 11, inner_last, inner_first)
  addi  a0, a0, 3
  sw    a0, 0(s0)
inner_last:
  YIELD
  LOOP_END(1, inner_first)
  add   a2, a2, a0
outer_last:
  sw    a2, 4(s0)
  LOOP_END(0, outer_first)

  // One-instruction body
  li    t1, 6
  LOOP_BEGIN(0, 6, single_last, single_first)
single_last:
  addi  a3, a3, 7
  LOOP_END(0, single_first)
  sw    a3, 8(s0)

  // Counts of zero and one run the body once
  li    t1, 0
  LOOP_BEGIN(0, 6, zero_last, zero_first)
zero_last:
  addi  a4, a4, 1
  LOOP_END(0, zero_first)
  li    t1, 1
  LOOP_BEGIN(0, 6, one_last, one_first)
zero_one:
  addi  a4, a4, 2
one_last:
  addi  a4, a4, 4
  LOOP_END(0, one_first)
  sw    a4, 12(s0)

  // A divide at the loop end, retried while the other context divides
  li    t1, 5
  li    a5, 1000
  LOOP_BEGIN(0, 6, div_last, div_first)
  addi  a5, a5, 77
  divu  a7, a5, t1
  YIELD
div_last:
  divu  a6, a5, t1
  LOOP_END(0, div_first)
  sw    a6, 16(s0)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 32
