/* ============================================================================
 * squash.S : bank stores and loads met by an abort in every stage
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Every store writes run << 16 | count, and the loads read the words back */
task_g:
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  t1, s1, 1
  sw    t1, 0(t0)

  li    a0, 13
  CLAIM(a0)
  li    s0, BANK_ADDR(13, 0)
  lw    t1, 0(s0)
  addi  t1, s1, 1
  STORE_MBOX(1, t1)
  slli  s2, s1, 16

  .option push
  .option norvc
bank_loop:
  addi  s2, s2, 1
  sw    s2, 0(s0)
  lw    a1, 0(s0)
  addi  s2, s2, 1
  sw    s2, 4(s0)
  lw    a2, 4(s0)
  add   a3, a1, a2
  j     bank_loop
  .option pop
