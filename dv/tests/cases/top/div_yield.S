/* ============================================================================
 * div_yield.S : divide, yield, and a divide opening the next context
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* a: a divide, then yields until b has stored its results */
task_a:
  li    s0, MBOX
  li    a0, 1000003
  li    a1, 7
  div   s1, a0, a1
1:
  YIELD
  lw    t0, 12(s0)
  beqz  t0, 1b
  sw    s1, 0(s0)
  MARK(2, 1)
  PARK

/* b: starts with a divide while the divider may still serve a */
task_b:
  div   s2, a2, a3
  li    s0, MBOX
  li    a2, -123456789
  li    a3, 1000
  div   s2, a2, a3
  rem   s3, a2, a3
  sw    s2, 4(s0)
  sw    s3, 16(s0)
  MARK(3, 1)
  PARK
