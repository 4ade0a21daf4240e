/* ============================================================================
 * bit_jobs.S : two tasks running job tables on the bit accelerator
 * ========================================================================== */

#include "top.h"

#define UNIT_BIT        4
#define TABLE_A         0x11100
#define TABLE_B         0x11480
#define RESULT_A        16
#define RESULT_B        100
#define JOB_BYTES       44

/* Job table: jobs, bank mask, then per job the variant, three descriptor
 * pairs and four parameter words. The variant selects op and slot mask. */

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_a:
  li    s1, TABLE_A
  li    s2, MBOX + 4 * RESULT_A
  li    s3, MBOX + 4
  j     run_table

task_b:
  li    s1, TABLE_B
  li    s2, MBOX + 4 * RESULT_B
  li    s3, MBOX + 8
  j     run_table

run_table:
  lw    s4, 0(s1)
  lw    s5, 4(s1)
  addi  s1, s1, 8

  /* claim the banks of the mask */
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

job_next:
  beqz  s4, table_done
  lw    a0, 4(s1)
  lw    a1, 8(s1)
  SETDESC(0, a0, a1)
  lw    a0, 12(s1)
  lw    a1, 16(s1)
  SETDESC(1, a0, a1)
  lw    a0, 20(s1)
  lw    a1, 24(s1)
  SETDESC(2, a0, a1)
  lw    a0, 28(s1)
  SETPARAM(0, a0)
  lw    a0, 32(s1)
  SETPARAM(1, a0)
  lw    a0, 36(s1)
  SETPARAM(2, a0)
  lw    a0, 40(s1)
  SETPARAM(3, a0)
  lw    t0, 0(s1)
  slli  t0, t0, 3
  la    t1, variants
  add   t1, t1, t0
  jr    t1

  .option push
  .option norvc
variants:
  ISSUE(UNIT_BIT, 1, 0, 3)
  j     issued
  ISSUE(UNIT_BIT, 2, 0, 7)
  j     issued
  ISSUE(UNIT_BIT, 3, 0, 3)
  j     issued
  ISSUE(UNIT_BIT, 4, 0, 1)
  j     issued
  ISSUE(UNIT_BIT, 5, 0, 3)
  j     issued
  ISSUE(UNIT_BIT, 6, 0, 3)
  j     issued
  ISSUE(UNIT_BIT, 0x7F, 0, 3)
  j     issued
  ISSUE(UNIT_BIT, 4, 0, 3)
  j     issued
  .option pop

issued:
  li    a0, 1 << UNIT_BIT
  VWAIT(a0)
  VRESC(t0, 0, 0)
  VRES(t1, 1, 0)
  VRES(t2, 2, 0)
  sw    t0, 0(s2)
  sw    t1, 4(s2)
  sw    t2, 8(s2)
  addi  s2, s2, 12
  addi  s1, s1, JOB_BYTES
  addi  s4, s4, -1
  j     job_next

table_done:
  li    t0, 1
  sw    t0, 0(s3)
  PARK
