/* ============================================================================
 * claim_release_sweep.S : claim and release behind a job, abort swept
 * ========================================================================== */

#include "top.h"

#define SHARED          4
#define ROUND_TB        (CFG + 0x24)
#define ROUND_G         (CFG + 0x20)
#define MODE            (CFG + 0x28)

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, task_n, task_h, idle, idle, idle, idle, idle)

idle:
  PARK

/* g: once per round, a claim of the shared bank ticketed behind the VMUL and
 * release of n, followed by a release (MODE 0), nothing (MODE 1) or a give to
 * group 3 (MODE 2). The round number in data memory keeps a restarted g from
 * claiming twice in one round. */
task_g:
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    t0, ROUND_TB
  lw    t1, 0(t0)
  li    t0, ROUND_G
  lw    t2, 0(t0)
  beq   t1, t2, task_g
  sw    t1, 0(t0)
  li    a0, SHARED
  CLAIM(a0)
  li    t0, MODE
  lw    t2, 0(t0)
  li    t3, 1
  beq   t2, t3, 2f
  bnez  t2, 1f
  li    a0, SHARED
  RELEASE(a0)
  j     2f
1:
  li    a0, SHARED
  li    a1, 3
  GIVE(a0, a1)
2:
  STORE_MBOX(2, t1)
  j     task_g

/* n: every round claims the shared bank, reads it with a VMUL, releases it
 * behind the VMUL and posts g */
task_n:
  li    a0, 8
  CLAIM(a0)
  li    a0, 9
  CLAIM(a0)
  li    s0, 0

round:
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, SHARED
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
  addi  s0, s0, 1
  STORE_MBOX(1, s0)
  j     round

/* h: releases the shared bank when posted after each give */
task_h:
  li    a0, 1 << EV_BANK
  WAIT(a1, a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a0, SHARED
  RELEASE(a0)
  j     task_h
