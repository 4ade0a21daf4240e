// =============================================================================
// fault_regwin.S : register window error response
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 5
  YIELD
  addi  a0, a0, 1
  li    t1, 0x20800
fault_here:
  sw    a0, 0(t1)
  .equ  fault_value, 0x20800
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 3

  .data
  .align 4
data:
  .space 32
