/* ============================================================================
 * ring_give.S : ring given behind a job, giver aborted
 * ========================================================================== */

#include "top.h"

#define RING            2

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(packet, task_h, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1, the packet group of channel 0. On the first detect it
 * runs a long VMUL reading the ring and gives the ring to group 2 behind it.
 * After the abort the next detect is a fresh packet, marked at MBOX + 8. */
packet:
  li    a0, 1 << EV_DETECT0
  WAIT(a1, a0)
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  t1, s1, 1
  sw    t1, 0(t0)
  bnez  s1, fresh

  li    a0, 5
  CLAIM(a0)
  li    a0, 6
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_DESC(2, 0x10)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, RING
  li    a1, 2
  GIVE(a0, a1)
  li    a0, 1
  POST(a0)
  MARK(1, 1)
  PARK

fresh:
  MARK(2, 1)
  PARK

/* Context 1, group 2: a VMUL writing the ring behind the give, loads of the
 * ring once the bank event arrives, and the release when posted */
task_h:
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
  LOAD_DESC(0, 0x20)
  LOAD_DESC(1, 0x28)
  LOAD_DESC(2, 0x30)
  LOAD_PARAM(0x18)
  ISSUE(UNIT_CMAC0, OP_VMUL, 1, 7)
  MARK(3, 1)

  li    a0, 1 << EV_BANK
  WAIT(a1, a0)
  STORE_MBOX(4, a1)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 1)
  STORE_MBOX(5, t0)
  li    t0, BANK_ADDR(RING, 3)
  lw    t1, 0(t0)
  STORE_MBOX(6, t1)
  li    t0, BANK_ADDR(RING, 15)
  lw    t1, 0(t0)
  STORE_MBOX(7, t1)
  MARK(8, 1)

  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, RING
  RELEASE(a0)
  MARK(9, 1)
  PARK
