/* ============================================================================
 * dma_loop.S : DMA traffic in two contexts until the testbench resets
 * ========================================================================== */

#include "top.h"

#define UNIT_DMA        5

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0: system memory to bank 3, over and over */
task_a:
  li    a0, 3
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_PARAM(0x20)
  li    s0, 0
1:
  ISSUE(UNIT_DMA, 0, 0, 1)
  li    a0, 1 << UNIT_DMA
  VWAIT(a0)
  VRESC(s1, 0, 0)
  STORE_MBOX(1, s1)
  addi  s0, s0, 1
  STORE_MBOX(2, s0)
  j     1b

/* Context 1: bank 4 to system memory, over and over */
task_b:
  li    a0, 4
  CLAIM(a0)
  LOAD_DESC(0, 0x08)
  LOAD_PARAM(0x24)
  li    s0, 0
1:
  ISSUE(UNIT_DMA, 0, 0, 1)
  li    a0, 1 << UNIT_DMA
  VWAIT(a0)
  VRESC(s1, 0, 0)
  STORE_MBOX(3, s1)
  addi  s0, s0, 1
  STORE_MBOX(4, s0)
  j     1b
