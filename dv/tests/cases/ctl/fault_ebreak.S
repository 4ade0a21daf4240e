// =============================================================================
// fault_ebreak.S : ebreak halts without abort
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
  ebreak
  .set  fault_value, fault_here
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 7

  .data
  .align 4
data:
  .space 32
