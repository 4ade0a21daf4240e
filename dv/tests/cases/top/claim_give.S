/* ============================================================================
 * claim_give.S : claim and give ticketed, abort before the claim is served
 * ========================================================================== */

#include "top.h"

#define SHARED          9

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, task_n, task_h, idle, idle, idle, idle, idle)

idle:
  PARK

/* g: claim of the shared bank behind the VMUL and release of n, then a give
 * to h behind the claim */
task_g:
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, SHARED
  CLAIM(a0)
  li    a0, SHARED
  li    a1, 3
  GIVE(a0, a1)
  li    a0, 2
  POST(a0)
  MARK(1, 1)
  PARK

/* n: long VMUL reading the shared bank, then its release */
task_n:
  li    a0, SHARED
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
  li    a0, SHARED
  RELEASE(a0)
  li    a0, 0
  POST(a0)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 0)
  STORE_MBOX(0, t0)
  MARK(9, 1)
  PARK

/* h: waits for the bank, then a VMUL writing it and loads of it */
task_h:
  li    a0, 12
  CLAIM(a0)
  li    a0, 13
  CLAIM(a0)
  li    t0, BANK_ADDR(12, 0)
  lw    t1, 0(t0)
  li    t0, BANK_ADDR(13, 0)
  lw    t1, 0(t0)
  li    a0, 1 << EV_BANK
  WAIT(a1, a0)

  li    a0, 1 << EV_SW
  WAIT(a1, a0)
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
  PARK
