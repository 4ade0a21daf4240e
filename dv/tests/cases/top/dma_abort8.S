/* ============================================================================
 * dma_abort8.S : abort with eight reads in flight while another context reads
 * ========================================================================== */

#include "top.h"

#define UNIT_DMA        5

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0: a long read into bank 3, then waits to be aborted */
task_a:
  li    a0, 3
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_PARAM(0x20)
  ISSUE(UNIT_DMA, 0, 0, 1)
  MARK(1, 1)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  MARK(7, 1)
  PARK

/* Context 1: on the testbench's post, a read into bank 4 */
task_b:
  li    a0, 4
  CLAIM(a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  LOAD_DESC(0, 0x08)
  LOAD_PARAM(0x24)
  ISSUE(UNIT_DMA, 0, 0, 1)
  MARK(2, 1)
  li    a0, 1 << UNIT_DMA
  VWAIT(a0)
  VRESC(s1, 0, 0)
  STORE_MBOX(3, s1)
  MARK(6, 1)
  PARK
