/* ============================================================================
 * edf_yield.S : deadline task yielding beside an always-READY background task
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_bg, task_dl, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_bg:
  li    s0, MBOX
  li    s1, 0
1:
  addi  s1, s1, 1
  sw    s1, 32(s0)
  YIELD
  j     1b

task_dl:
  li    s0, MBOX
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    t0, 3000
  REARM(t0)
  li    s1, 0
  li    s2, 50
1:
  addi  s1, s1, 1
  xori  t1, s1, 0x55
  add   t2, t1, s1
  YIELD
  blt   s1, s2, 1b
  DONE
  sw    s1, 4(s0)
  MARK(2, 1)
  PARK
