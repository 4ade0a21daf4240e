/* ============================================================================
 * fft_kill.S : FFT killed mid-job with another group's FFT queued
 * ========================================================================== */

#include "top.h"

#define JOB(off)                        \
  lw    a2, (off)(s1);                  \
  lw    a3, (off) + 4(s1);              \
  lw    a4, (off) + 8(s1);              \
  lw    a5, (off) + 12(s1);             \
  lw    a6, (off) + 16(s1);             \
  SETDESC(0, a3, a4);                   \
  SETDESC(1, a5, a6);                   \
  SETPARAM(0, a2);                      \
  ISSUE(UNIT_CMAC0, OP_FFT, 0, 3)

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, task_h, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* g: 1,024-point FFT on banks 1 and 2, result in mailbox words 0 to 2 */
task_g:
  li    s0, MBOX
  li    s1, CFG
  li    a0, 1
  CLAIM(a0)
  li    a0, 2
  CLAIM(a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  JOB(0x48)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 0)
  VRES(t1, 1, 0)
  VRES(t2, 2, 0)
  sw    t0, 0(s0)
  sw    t1, 4(s0)
  sw    t2, 8(s0)
  MARK(13, 1)
  PARK

/* h: 256-point FFT on banks 3 and 4, result in mailbox words 4 to 6 */
task_h:
  li    s0, MBOX
  li    s1, CFG
  li    a0, 3
  CLAIM(a0)
  li    a0, 4
  CLAIM(a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  JOB(0x5c)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 0)
  VRES(t1, 1, 0)
  VRES(t2, 2, 0)
  sw    t0, 16(s0)
  sw    t1, 20(s0)
  sw    t2, 24(s0)
  MARK(14, 1)
  PARK
