/* ============================================================================
 * arm_store.S : deadline arm stores met by an abort of their own group
 * ========================================================================== */

#include "top.h"

#define GRP1_CMD        0x2043C

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Arm the group's deadline over and over, with a heartbeat in MBOX word 1 */
task_g:
  li    s0, GRP1_CMD
  li    s1, 1
  li    s2, MBOX + 4
  li    s3, 0
  .option push
  .option norvc
arm_loop:
  sw    s1, 0(s0)
  addi  s3, s3, 1
  sw    s3, 0(s2)
  addi  s4, s3, 3
  j     arm_loop
  .option pop
