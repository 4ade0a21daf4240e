/* ============================================================================
 * give_abort.S : bank given under a running job, giver aborted
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, task_h, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* g: J1 reads bank 5, then give(5, h) and post h */
task_g:
  li    a0, 5
  CLAIM(a0)
  li    a0, 6
  CLAIM(a0)
  li    a0, 7
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_DESC(2, 0x10)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, 5
  li    a1, 2
  GIVE(a0, a1)
  li    a0, 1
  POST(a0)
  PARK

/* h: J2 writes bank 5, then waits for the bank, the job and reads it */
task_h:
  li    a0, 8
  CLAIM(a0)
  li    a0, 14
  CLAIM(a0)
  li    t0, BANK_ADDR(8, 0)
  lw    t1, 0(t0)
  li    t0, BANK_ADDR(14, 0)
  lw    t1, 0(t0)
  li    a0, 1 << EV_BANK
  WAIT(a1, a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  LOAD_DESC(0, 0x20)
  LOAD_DESC(1, 0x28)
  LOAD_DESC(2, 0x30)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 1, 7)
  MARK(1, 1)
  li    a0, 1 << EV_BANK
  WAIT(a1, a0)
  STORE_MBOX(2, a1)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 1)
  STORE_MBOX(3, t0)
  li    t0, BANK_ADDR(5, 3)
  lw    t1, 0(t0)
  STORE_MBOX(4, t1)
  li    t0, BANK_ADDR(5, 15)
  lw    t1, 0(t0)
  STORE_MBOX(5, t1)
  MARK(6, 1)
  PARK
