/* ============================================================================
 * dma_late_b.S : write responses of an aborted DMA write arrive late
 * ========================================================================== */

#include "top.h"

#define UNIT_DMA        5

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_a:
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  t1, s1, 1
  sw    t1, 0(t0)
  li    a0, 3
  CLAIM(a0)
  bnez  s1, again

  /* First run: bank 3 to memory, then wait to be aborted */
  LOAD_DESC(0, 0x00)
  LOAD_PARAM(0x20)
  ISSUE(UNIT_DMA, 0, 0, 1)
  MARK(1, 1)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  MARK(7, 1)
  PARK

/* After the restart: a new write on the same ID */
again:
  LOAD_DESC(0, 0x00)
  LOAD_PARAM(0x24)
  ISSUE(UNIT_DMA, 0, 1, 1)
  MARK(2, 1)
  li    a0, 1 << UNIT_DMA
  VWAIT(a0)
  VRESC(s1, 0, 1)
  STORE_MBOX(3, s1)
  MARK(6, 1)
  PARK
