// =============================================================================
// latency_b.S : yields whose resume PCs are halfword aligned, 32-bit successors
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  li    t0, 8
  li    a0, 0
  .balign 4
1:
  c.nop
  YIELD
  lui   a1, 0x54321
  addi  a0, a0, 3
  addi  t0, t0, -1
  c.nop
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION
