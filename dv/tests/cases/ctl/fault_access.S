// =============================================================================
// fault_access.S : load from ITCM
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, data
  li    a0, 5
  YIELD
  addi  a0, a0, 1
  li    t1, 0x100
fault_here:
  lw    a1, 0(t1)
  .equ  fault_value, 0x100
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 3

  .data
  .align 4
data:
  .space 32
