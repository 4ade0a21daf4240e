// =============================================================================
// fault_scalar.S : bank load by a group that does not own the bank
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 5
  YIELD
  addi  a0, a0, 1
  li    t1, 0x83010
fault_here:
  lw    a1, 0(t1)
  .equ  fault_value, 0x83010
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 6

  .data
  .align 4
data:
  .space 32
