// =============================================================================
// fault_csr.S : write to a read-only CSR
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
  .insn i 0x73, 1, x0, a0, -0x400
  .equ  fault_value, 0xc0051073
  TEST_END

  TOHOST_SECTION

  .equ  fault_cause, 1

  .data
  .align 4
data:
  .space 32
