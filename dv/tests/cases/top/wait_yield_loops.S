/* ============================================================================
 * wait_yield_loops.S : wait at loop start, yield at loop end
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_x, task_y, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* x: each pass of its loop starts with a wait for SW */
task_x:
  li    s0, MBOX
  li    s1, 0
  li    s2, 10
  li    s3, 1 << EV_SW
  LOOP_BEGIN(0, 18, x_last, x_first)
  WAIT(a1, s3)
  addi  s1, s1, 1
x_last:
  sw    s1, 0(s0)
  PARK

/* y: posts x every fourth pass and yields as the last loop instruction */
task_y:
  li    s0, MBOX
  li    s1, 0
  li    s2, 30
  li    s3, 0
  LOOP_BEGIN(0, 18, y_last, y_first)
  addi  s1, s1, 1
  sw    s1, 4(s0)
  andi  t0, s1, 3
  bnez  t0, 1f
  POST(s3)
1:
  nop
y_last:
  YIELD
  sw    s1, 8(s0)
  MARK(3, 1)
  PARK
