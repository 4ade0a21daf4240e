/* ============================================================================
 * bit_budget.S : deinterleave, descramble and CRC issued back to back
 * ========================================================================== */

#include "top.h"

#define UNIT_BIT        4
#define TABLE_A         0x11100
#define RESULT_A        16
#define JOB_BYTES       44

#define LOAD_JOB(n)                     \
  lw    a0, JOB_BYTES * (n) + 4(s1);    \
  lw    a1, JOB_BYTES * (n) + 8(s1);    \
  SETDESC(0, a0, a1);                   \
  lw    a0, JOB_BYTES * (n) + 12(s1);   \
  lw    a1, JOB_BYTES * (n) + 16(s1);   \
  SETDESC(1, a0, a1);                   \
  lw    a0, JOB_BYTES * (n) + 28(s1);   \
  SETPARAM(0, a0);                      \
  lw    a0, JOB_BYTES * (n) + 32(s1);   \
  SETPARAM(1, a0);                      \
  lw    a0, JOB_BYTES * (n) + 36(s1);   \
  SETPARAM(2, a0);                      \
  lw    a0, JOB_BYTES * (n) + 40(s1);   \
  SETPARAM(3, a0)

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_a:
  li    s1, TABLE_A
  li    s2, MBOX + 4 * RESULT_A
  lw    s5, 4(s1)
  addi  s1, s1, 8

  li    a0, 0
claim_next:
  srl   t0, s5, a0
  andi  t0, t0, 1
  beqz  t0, claim_skip
  CLAIM(a0)
claim_skip:
  addi  a0, a0, 1
  li    t0, 16
  blt   a0, t0, claim_next

  /* the three jobs in slots 0, 1 and 2 without waiting in between */
  LOAD_JOB(0)
  ISSUE(UNIT_BIT, 1, 0, 3)
  LOAD_JOB(1)
  ISSUE(UNIT_BIT, 3, 1, 3)
  LOAD_JOB(2)
  ISSUE(UNIT_BIT, 4, 2, 1)
  li    a0, 1 << UNIT_BIT
  VWAIT(a0)

  VRESC(t0, 0, 0)
  VRES(t1, 1, 0)
  VRES(t2, 2, 0)
  sw    t0, 0(s2)
  sw    t1, 4(s2)
  sw    t2, 8(s2)
  VRESC(t0, 0, 1)
  VRES(t1, 1, 1)
  VRES(t2, 2, 1)
  sw    t0, 12(s2)
  sw    t1, 16(s2)
  sw    t2, 20(s2)
  VRESC(t0, 0, 2)
  VRES(t1, 1, 2)
  VRES(t2, 2, 2)
  sw    t0, 24(s2)
  sw    t1, 28(s2)
  sw    t2, 32(s2)
  li    t0, 1
  li    t1, MBOX + 4
  sw    t0, 0(t1)
  PARK
