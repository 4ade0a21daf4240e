/* ============================================================================
 * dma_false_detect.S : DMA error during a false detect, real trigger held
 * ========================================================================== */

#include "top.h"

#define UNIT_DMA        5
#define CAP0_TRIGIDX    0x20920
#define GRP1_ABS        0x20428
#define GRP1_STATUS     0x2042C

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_g, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_g:
  li    a0, 1 << EV_DETECT0
  WAIT(a1, a0)
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  t1, s1, 1
  sw    t1, 0(t0)
  bnez  s1, packet

  /* First detect: eight read bursts, the first of which fails */
  li    a0, 5
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_PARAM(0x20)
  ISSUE(UNIT_DMA, 0, 0, 1)
  MARK(1, 1)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  MARK(7, 1)
  PARK

/* After the restart: the held trigger is the packet */
packet:
  li    t0, CAP0_TRIGIDX
  lw    s2, 0(t0)
  li    t0, GRP1_STATUS
  lw    s3, 0(t0)
  li    t0, GRP1_ABS
  lw    s4, 0(t0)
  andi  t1, s2, 1023
  slli  t1, t1, 2
  li    t0, BANK_ADDR(2, 0)
  add   t0, t0, t1
  lw    s5, 0(t0)
  STORE_MBOX(2, s2)
  STORE_MBOX(3, s3)
  STORE_MBOX(4, s4)
  STORE_MBOX(5, s5)
  DONE
  MARK(6, 1)
  PARK
