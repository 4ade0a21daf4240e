/* ============================================================================
 * own_pair.S : two groups using their own banks, aborted one after the other
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1: bank 12, heartbeat MBOX 1. The two contexts hand the
 * controller to each other by post and wait while they hold their banks. */
task_a:
  li    s0, BANK_ADDR(12, 0)
  li    s1, 12
  li    s2, MBOX + 4
  li    s4, 1
  j     own_start

/* Context 1, group 2: bank 13, heartbeat MBOX 3 */
task_b:
  li    s0, BANK_ADDR(13, 0)
  li    s1, 13
  li    s2, MBOX + 12
  li    s4, 0
own_start:
  li    s5, 1 << EV_SW

  .option push
  .option norvc
own_loop:
  CLAIM(s1)
  addi  s3, s3, 1
  sw    s3, 0(s0)
  POST(s4)
  WAIT(a1, s5)
  lw    a0, 0(s0)
  bne   a0, s3, own_bad
  RELEASE(s1)
  sw    s3, 0(s2)
  j     own_loop
own_bad:
  sw    a0, 4(s2)
  j     own_loop
  .option pop
