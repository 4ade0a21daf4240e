/* ============================================================================
 * fft4.S : one FFT per antenna of a four-port capture
 * ========================================================================== */

#include "top.h"

#define JOB(slot, off)                  \
  lw    a2, (off)(s1);                  \
  lw    a3, (off) + 4(s1);              \
  lw    a4, (off) + 8(s1);              \
  lw    a5, (off) + 12(s1);             \
  lw    a6, (off) + 16(s1);             \
  SETDESC(0, a3, a4);                   \
  SETDESC(1, a5, a6);                   \
  SETPARAM(0, a2);                      \
  ISSUE(UNIT_CMAC0, OP_FFT, slot, 3)

#define RESULT(slot)                    \
  VRESC(t0, 0, slot);                   \
  VRES(t1, 1, slot);                    \
  VRES(t2, 2, slot);                    \
  sw    t0, 16 * (slot)(s0);            \
  sw    t1, 16 * (slot) + 4(s0);        \
  sw    t2, 16 * (slot) + 8(s0)

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task:
  li    s0, MBOX
  li    s1, CFG
  li    a0, 8
  CLAIM(a0)
  li    a0, 9
  CLAIM(a0)
  li    a0, 10
  CLAIM(a0)
  li    a0, 11
  CLAIM(a0)
  li    a0, 1 << EV_WMARK0
  WAIT(a1, a0)

  /* The third and fourth issues find the queue full and retry */
  JOB(0, 0x48)
  JOB(1, 0x5c)
  JOB(2, 0x70)
  JOB(3, 0x84)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  RESULT(0)
  RESULT(1)
  RESULT(2)
  RESULT(3)
  li    t0, 1
  sw    t0, MBOX_ROUND(s0)
  PARK
