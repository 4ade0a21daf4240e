/* ============================================================================
 * adjacent.S : adjacent jobs on one bank, jobs after ownership operations
 * ========================================================================== */

#include "top.h"

#define GAP0
#define GAP1    nop
#define GAP2    nop; nop
#define GAP3    nop; nop; nop

/* Two FFTs with the same descriptors: the second transforms the first's output */
#define FFT_PAIR(gap, slot0, slot1, tag)   \
  MARK(tag, 0);                           \
  ISSUE(UNIT_CMAC0, OP_FFT, slot0, 3);    \
  gap;                                    \
  ISSUE(UNIT_CMAC0, OP_FFT, slot1, 3);    \
  VWAIT(s6);                              \
  VRES(t0, 0, slot0);                     \
  STORE_MBOX(tag + 1, t0);                \
  VRES(t0, 1, slot0);                     \
  STORE_MBOX(tag + 2, t0);                \
  VRES(t0, 2, slot0);                     \
  STORE_MBOX(tag + 3, t0);                \
  VRES(t0, 0, slot1);                     \
  STORE_MBOX(tag + 4, t0);                \
  VRES(t0, 1, slot1);                     \
  STORE_MBOX(tag + 5, t0);                \
  VRES(t0, 2, slot1);                     \
  STORE_MBOX(tag + 6, t0);                \
  MARK(tag, 1);                           \
  li    a0, 1 << EV_SW;                   \
  WAIT(a1, a0)

/* claim(6), a job writing bank 6, its result read back, then scrub and release */
#define CLAIM_JOB(gap, index)             \
  li    a0, 6;                            \
  CLAIM(a0);                              \
  gap;                                    \
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7);       \
  VWAIT(s6);                              \
  li    t0, BANK_ADDR(6, 7);              \
  lw    t1, 0(t0);                        \
  STORE_MBOX(64 + index, t1);             \
  sw    x0, 0(t0);                        \
  li    a0, 6;                            \
  RELEASE(a0)

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task:
  li    s6, 1 << UNIT_CMAC0
  li    a0, 1
  CLAIM(a0)
  li    a0, 3
  CLAIM(a0)
  li    a0, 4
  CLAIM(a0)
  li    a0, 5
  CLAIM(a0)
  li    t0, BANK_ADDR(5, 0)
  lw    t1, 0(t0)

  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_PARAM(0x18)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  FFT_PAIR(GAP0, 0, 1, 0)
  FFT_PAIR(GAP1, 2, 3, 8)
  FFT_PAIR(GAP2, 0, 1, 16)
  FFT_PAIR(GAP3, 2, 3, 24)

  LOAD_DESC(0, 0x20)
  LOAD_DESC(1, 0x28)
  LOAD_DESC(2, 0x30)
  LOAD_PARAM(0x38)
  CLAIM_JOB(GAP0, 0)
  CLAIM_JOB(GAP1, 1)
  CLAIM_JOB(GAP2, 2)
  CLAIM_JOB(GAP3, 3)
  MARK(70, 1)
  PARK
