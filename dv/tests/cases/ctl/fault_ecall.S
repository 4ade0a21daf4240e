// =============================================================================
// fault_ecall.S : ecall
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
  ecall
  .equ  fault_value, 0x00000073
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 1

  .data
  .align 4
data:
  .space 32
