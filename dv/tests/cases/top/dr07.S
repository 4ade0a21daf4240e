/* ============================================================================
 * dr07.S : ticket order after the abort of a claiming group
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_n, task_g, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* n: long VMUL reading bank 9, then release(9) queued behind it */
task_n:
  li    a0, 9
  CLAIM(a0)
  li    a0, 10
  CLAIM(a0)
  li    a0, 11
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_DESC(2, 0x10)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, 9
  RELEASE(a0)
  li    a0, 1
  POST(a0)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 0)
  STORE_MBOX(0, t0)
  MARK(2, 1)
  PARK

/* g: claim(9) behind the release, then a job writing bank 9 */
task_g:
  li    a0, 12
  CLAIM(a0)
  li    a0, 13
  CLAIM(a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, 9
  CLAIM(a0)
  LOAD_DESC(0, 0x20)
  LOAD_DESC(1, 0x28)
  LOAD_DESC(2, 0x30)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  MARK(1, 1)
  PARK
