// =============================================================================
// fault_illegal.S : illegal encoding
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 5
  YIELD
  addi  a0, a0, 1
fault_here:
  .word 0xffffffff
  .equ  fault_value, 0xffffffff
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 1

  .data
  .align 4
data:
  .space 32
