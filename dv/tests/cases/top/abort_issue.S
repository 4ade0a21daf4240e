/* ============================================================================
 * abort_issue.S : loop issuing jobs, aborted from outside
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_g:
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  t1, s1, 1
  sw    t1, 0(t0)

  /* Claims, then a load that waits until they are served */
  li    a0, 1
  CLAIM(a0)
  li    a0, 2
  CLAIM(a0)
  li    t0, BANK_ADDR(2, 0)
  lw    t1, 0(t0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_PARAM(0x18)
  li    t0, 12
  bge   s1, t0, last_run

  /* Runs 0 to 11: a one-instruction loop body that issues a DOT */
  addi  t1, s1, 1
  STORE_MBOX(1, t1)
  li    s2, 400
  LOOP_BEGIN(0, 18, issue_last, issue_first)
issue_last:
  ISSUE(UNIT_CMAC0, OP_DOT, 0, 3)
  MARK(2, 1)
  PARK

/* After the aborts: one DOT, vwait and its result */
last_run:
  ISSUE(UNIT_CMAC0, OP_DOT, 2, 3)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 2)
  VRES(t1, 1, 2)
  STORE_MBOX(3, t0)
  STORE_MBOX(4, t1)
  MARK(5, 1)
  PARK
