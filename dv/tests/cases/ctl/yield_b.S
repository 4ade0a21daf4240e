// =============================================================================
// yield_b.S : forwarding across a yield, compressed code and calls
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s11, data
  li    s0, 0x55
  li    t0, 9
1:
  c.addi s0, 3
  YIELD
bp_here:
  c.mv  a0, s0
  jal   ra, twist
  sh    a0, 2(s11)
  lhu   a1, 2(s11)
  YIELD
  xor   s0, s0, a1
  addi  t0, t0, -1
  bnez  t0, 1b
  sw    s0, 8(s11)
  TEST_END

twist:
  slli  a0, a0, 3
  YIELD
  srai  a0, a0, 1
  ret

  TOHOST_SECTION

  .data
  .align 4
data:
  .space 16
