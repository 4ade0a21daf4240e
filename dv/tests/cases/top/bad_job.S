/* ============================================================================
 * bad_job.S : refused jobs on CMAC0 followed by the other stream's job
 * ========================================================================== */

#include "top.h"

#define OP_UNDEFINED    6

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(bad, good, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0 (group 1) owns banks 0 to 2. On each post it issues the job that
 * the configuration block describes (CFG + 0 to 27, kind at CFG + 28), posts
 * context 1 and stores the job's status word at MBOX + 0. */
bad:
  li    a0, 0
  CLAIM(a0)
  li    a0, 1
  CLAIM(a0)
  li    a0, 2
  CLAIM(a0)
  li    s6, 1 << UNIT_CMAC0
  li    s2, MBOX

1:
  li    t0, 1 << EV_SW
  WAIT(t1, t0)
  LOAD_DESC(0, 0)
  LOAD_DESC(1, 8)
  LOAD_DESC(2, 16)
  LOAD_PARAM(24)
  li    t3, CFG + 28
  lw    s3, 0(t3)
  li    t4, 1
  beq   s3, t4, 11f
  li    t4, 2
  beq   s3, t4, 12f
  li    t4, 3
  beq   s3, t4, 13f
  li    t4, 4
  beq   s3, t4, 14f
  li    t4, 5
  beq   s3, t4, 15f
  li    t4, 6
  beq   s3, t4, 16f
  j     2f
11:
  ISSUE(UNIT_CMAC0, OP_FFT, 0, 3)
  j     2f
12:
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  j     2f
13:
  ISSUE(UNIT_CMAC0, OP_UNDEFINED, 0, 7)
  j     2f
14:
  ISSUE(UNIT_CMAC0, OP_FFT, 0, 1)
  j     2f
15:
  ISSUE(UNIT_CMAC0, OP_DOT, 0, 3)
  j     2f
16:
  /* descriptor slot 3 has no port on CMAC0: refused at issue */
  ISSUE(UNIT_CMAC0, OP_FFT, 0, 11)
2:
  li    a0, 1
  POST(a0)
  VWAIT(s6)
  VRESC(t1, 0, 0)
  sw    t1, 0(s2)
  j     1b

/* Context 1 (group 2) owns banks 10 to 12 and runs a VMUL of 64 words on
 * each post, with descriptors at CFG + 32 to 55 and parameter at CFG + 56,
 * loaded once before the first post.
 * It stores the status word at MBOX + 4 and counts rounds at MBOX + 8. */
good:
  li    a0, 10
  CLAIM(a0)
  li    a0, 11
  CLAIM(a0)
  li    a0, 12
  CLAIM(a0)
  li    s6, 1 << UNIT_CMAC0
  li    s2, MBOX

  LOAD_DESC(0, 32)
  LOAD_DESC(1, 40)
  LOAD_DESC(2, 48)
  LOAD_PARAM(56)
  li    t0, 1 << EV_SW

  /* the issue is the first instruction after the wake */
3:
  WAIT(t1, t0)
  ISSUE(UNIT_CMAC0, OP_VMUL, 1, 7)
  VWAIT(s6)
  VRESC(t1, 0, 1)
  sw    t1, 4(s2)
  lw    t2, 8(s2)
  addi  t2, t2, 1
  sw    t2, 8(s2)
  li    t0, 1 << EV_SW
  j     3b
