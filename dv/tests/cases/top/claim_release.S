/* ============================================================================
 * claim_release.S : claim served, abort before the ticketed release
 * ========================================================================== */

#include "top.h"

#define SHARED          4

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, task_n, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* g: claim of the shared bank, a long VMUL reading it, then the release
 * ticketed behind the VMUL */
task_g:
  li    a0, 5
  CLAIM(a0)
  li    a0, 6
  CLAIM(a0)
  li    a0, SHARED
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_DESC(2, 0x10)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, SHARED
  RELEASE(a0)
  li    a0, 1
  POST(a0)
  MARK(1, 1)
  PARK

/* n: claim of the shared bank behind the release of g, then a VMUL writing
 * it and loads of it once the bank event arrives */
task_n:
  li    a0, 8
  CLAIM(a0)
  li    a0, 9
  CLAIM(a0)
  li    t0, BANK_ADDR(8, 0)
  lw    t1, 0(t0)
  li    t0, BANK_ADDR(9, 0)
  lw    t1, 0(t0)
  li    a0, 1 << EV_BANK
  WAIT(a1, a0)

  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, SHARED
  CLAIM(a0)
  MARK(2, 1)

  li    a0, 1 << EV_BANK
  WAIT(a1, a0)
  STORE_MBOX(3, a1)
  LOAD_DESC(0, 0x20)
  LOAD_DESC(1, 0x28)
  LOAD_DESC(2, 0x30)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 1, 7)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 1)
  STORE_MBOX(4, t0)
  li    t0, BANK_ADDR(SHARED, 3)
  lw    t1, 0(t0)
  STORE_MBOX(5, t1)
  li    t0, BANK_ADDR(SHARED, 15)
  lw    t1, 0(t0)
  STORE_MBOX(6, t1)
  MARK(7, 1)

  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, SHARED
  RELEASE(a0)
  MARK(8, 1)
  PARK
