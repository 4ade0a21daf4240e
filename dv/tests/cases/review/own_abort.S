/* ============================================================================
 * own_abort.S : claim, store and release met by an abort of the group
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1: claim bank 12, store, load, release; heartbeat MBOX 1 */
task_a:
  li    s0, BANK_ADDR(12, 0)
  li    s1, 12
  li    s2, MBOX
  li    s3, 0
  .option push
  .option norvc
a_loop:
  CLAIM(s1)
  addi  s3, s3, 1
  sw    s3, 0(s0)
  lw    a0, 0(s0)
  RELEASE(s1)
  sw    s3, 4(s2)
  j     a_loop

/* Context 1, group 2: on each post take bank 12 once and count in MBOX 3 */
task_b:
  li    s0, BANK_ADDR(12, 4)
  li    s1, 12
  li    s2, MBOX
  li    s3, 0
  li    s4, 1 << EV_SW
b_loop:
  WAIT(a1, s4)
  CLAIM(s1)
  addi  s3, s3, 1
  sw    s3, 0(s0)
  lw    a1, 0(s0)
  bne   a1, s3, b_bad
  RELEASE(s1)
  sw    s3, 12(s2)
  j     b_loop
b_bad:
  sw    a1, 16(s2)
  j     b_loop
  .option pop
