// =============================================================================
// loops_b.S : loops with loads, branches and yields inside
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, table
  li    a0, 0
  li    t0, 8
  LOOP_BEGIN(0, 5, body_last, body_first)
  lw    a1, 0(s0)
  YIELD
  andi  a2, a1, 1
  beqz  a2, 1f
  add   a0, a0, a1
1:
  addi  s0, s0, 4
  YIELD
body_last:
  div   a3, a0, t0
  LOOP_END(0, body_first)
  la    s0, table
  sw    a0, 32(s0)
  sw    a3, 36(s0)

  // A yield as the last instruction, compressed body
  li    t1, 7
  LOOP_BEGIN(1, 6, y_last, y_first)
  c.addi a4, 5
  c.slli a4, 1
y_last:
  YIELD
  LOOP_END(1, y_first)
  sw    a4, 40(s0)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
table:
  .word 1, 2, 3, 4, 5, 6, 7, 8
  .space 16
