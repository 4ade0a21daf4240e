/* ============================================================================
 * handover_load.S : give, post and the receiver's immediate scalar load
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, task_h, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* g: long VMUL writing bank 10, give(10, h) and post h behind it */
task_g:
  li    a0, 8
  CLAIM(a0)
  li    a0, 9
  CLAIM(a0)
  li    a0, 10
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_DESC(2, 0x10)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, 10
  li    a1, 2
  GIVE(a0, a1)
  li    a0, 1
  POST(a0)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 0)
  STORE_MBOX(0, t0)
  PARK

/* h: loads the given bank as soon as it is posted */
task_h:
  li    s0, BANK_ADDR(10, 1000)
  li    s1, BANK_ADDR(10, 5)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  lw    t1, 0(s0)
  lw    t2, 0(s1)
  STORE_MBOX(1, t1)
  STORE_MBOX(2, t2)
  MARK(3, 1)
  PARK
