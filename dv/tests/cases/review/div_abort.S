/* ============================================================================
 * div_abort.S : divides of two contexts met by an abort of one of them
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1: divide, yield, check the quotient, heartbeat in MBOX 1 */
task_a:
  li    s5, 1000003
  li    s6, 7
  li    s9, 142857
  li    s2, MBOX
  li    s3, 0
  .option push
  .option norvc
a_loop:
  div   a0, s5, s6
  YIELD
  bne   a0, s9, a_bad
  addi  s3, s3, 1
  sw    s3, 4(s2)
  j     a_loop
a_bad:
  sw    a0, 8(s2)
  j     a_loop

/* Context 1, group 2: the same with other operands, heartbeat in MBOX 3 */
task_b:
  li    s5, -900009
  li    s6, 3
  li    s9, -300003
  li    s2, MBOX
  li    s3, 0
b_loop:
  div   a1, s5, s6
  YIELD
  bne   a1, s9, b_bad
  addi  s3, s3, 1
  sw    s3, 12(s2)
  j     b_loop
b_bad:
  sw    a1, 16(s2)
  j     b_loop
  .option pop
