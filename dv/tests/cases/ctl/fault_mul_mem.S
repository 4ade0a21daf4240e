// =============================================================================
// fault_mul_mem.S : bank load faulting in MEM with a multiply waiting on it
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a3, 7
  li    a0, 5
  YIELD
  li    t1, 0x83010
  mul   a4, a0, a3
fault_here:
  lw    a1, 0(t1)
  mul   a2, a1, a3
  mul   a5, a2, a4
  sw    a5, 0(s0)
  .equ  fault_value, 0x83010
  TEST_END

  TOHOST_SECTION
  .equ  fault_cause, 6

  .data
  .align 4
data:
  .space 32
