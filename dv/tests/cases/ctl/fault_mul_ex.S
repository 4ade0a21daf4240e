// =============================================================================
// fault_mul_ex.S : misaligned load faulting with a multiply waiting on it
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a3, 7
  li    a0, 5
  YIELD
  addi  a0, a0, 1
  mul   a4, a0, a3
fault_here:
  lw    a1, 2(s0)
  mul   a2, a1, a3
  mul   a5, a2, a4
  sw    a5, 0(s0)
  .set  fault_value, data + 2
  TEST_END

  TOHOST_SECTION
  .equ  fault_cause, 2

  .data
  .align 4
data:
  .space 32
