// =============================================================================
// fault_owner.S : job naming a bank of another group
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 5
  YIELD
  addi  a0, a0, 1
  li    t1, 0x00500000
  li    t2, 0x00000000
  SETDESC(0, t2, t1)
fault_here:
  .insn r 0x7B, 0, 3, x1, x1, x0
  .equ  fault_value, 5
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 4

  .data
  .align 4
data:
  .space 32
