/* ============================================================================
 * fft.S : captured blocks through FFT jobs on CMAC0
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(fft_task, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

fft_task:
  li    s0, MBOX
  li    s1, CFG

  /* Claim the work and preload banks listed by the testbench */
  lw    t0, 0(s1)
  addi  t1, s1, 4
1:
  beqz  t0, 2f
  lw    a0, 0(t1)
  CLAIM(a0)
  addi  t1, t1, 4
  addi  t0, t0, -1
  j     1b
2:
  li    s2, 0

round:
  /* The block is complete once the fill reaches the watermark */
  li    a0, 1 << EV_WMARK0
  WAIT(a1, a0)

  lw    s3, 0x40(s1)
  lw    a2, 0x48(s1)
  lw    a3, 0x4c(s1)
  lw    a4, 0x50(s1)
  lw    a5, 0x54(s1)
  lw    a6, 0x58(s1)
  SETDESC(0, a3, a4)
  SETDESC(1, a5, a6)
  SETPARAM(0, a2)
  ISSUE(UNIT_CMAC0, OP_FFT, 0, 3)

  li    t0, 2
  blt   s3, t0, 3f
  lw    a2, 0x5c(s1)
  lw    a3, 0x60(s1)
  lw    a4, 0x64(s1)
  lw    a5, 0x68(s1)
  lw    a6, 0x6c(s1)
  SETDESC(0, a3, a4)
  SETDESC(1, a5, a6)
  SETPARAM(0, a2)
  ISSUE(UNIT_CMAC0, OP_FFT, 1, 3)
3:
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)

  VRESC(t0, 0, 0)
  VRES(t1, 1, 0)
  VRES(t2, 2, 0)
  sw    t0, 0(s0)
  sw    t1, 4(s0)
  sw    t2, 8(s0)
  VRESC(t0, 0, 1)
  VRES(t1, 1, 1)
  VRES(t2, 2, 1)
  sw    t0, 16(s0)
  sw    t1, 20(s0)
  sw    t2, 24(s0)
  addi  s2, s2, 1
  sw    s2, MBOX_ROUND(s0)

  /* Give the ring back once the testbench has read the result */
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  lw    a0, 0x44(s1)
  RELEASE(a0)
  j     round
