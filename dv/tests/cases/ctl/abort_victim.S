// =============================================================================
// abort_victim.S : bank accesses and jobs until another context aborts it
// =============================================================================

#include "ak_test.h"

#define ISSUE(unit, op, slot, mask) .insn r 0x7B, unit, op, x##slot, x##mask, x0

  .section .text.init
  .globl _start
_start:
  li    t1, 0
  li    t2, 0
  SETDESC(0, t1, t2)
  li    s1, 0x80000
  li    t0, 1000
1:
  lw    a0, 0(s1)
  addi  a0, a0, 1
  sw    a0, 0(s1)
  ISSUE(0, 1, 0, 1)
  ISSUE(0, 2, 1, 1)
  YIELD
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION
