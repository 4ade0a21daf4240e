// =============================================================================
// fault_unbuilt.S : job to a unit that is not built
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
  .insn r 0x7B, 1, 3, x0, x1, x0
  .equ  fault_value, 0x0600907b
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 1

  .data
  .align 4
data:
  .space 32
