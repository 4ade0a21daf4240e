/* ============================================================================
 * yield_abort.S : yields that switch contexts met by an abort
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1: post context 1 and yield to it; heartbeat MBOX 1 */
task_a:
  li    s2, MBOX
  li    s4, 1
  li    s3, 0
  .option push
  .option norvc
a_loop:
  addi  s3, s3, 1
  sw    s3, 4(s2)
  POST(s4)
  YIELD
  addi  s5, s3, 7
  j     a_loop

/* Context 1, group 2 (higher priority): count in MBOX 3, then wait for SW */
task_b:
  li    s2, MBOX
  li    s3, 0
  li    s4, 1 << EV_SW
b_loop:
  addi  s3, s3, 1
  sw    s3, 12(s2)
  lw    a1, 12(s2)
  bne   a1, s3, b_bad
  WAIT(a2, s4)
  j     b_loop
b_bad:
  sw    a1, 16(s2)
  j     b_loop
  .option pop
