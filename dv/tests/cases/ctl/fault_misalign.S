// =============================================================================
// fault_misalign.S : misaligned load at a loop end
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 5
  YIELD
  addi  a0, a0, 1
  li    t0, 4
  LOOP_BEGIN(0, 5, last, first)
  addi  s0, s0, 2
  YIELD
fault_here:
last:
  lw    a1, -2(s0)
  LOOP_END(0, first)
  .set  fault_value, data + 2
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 2

  .data
  .align 4
data:
  .space 32
