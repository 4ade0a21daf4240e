/* ============================================================================
 * dma_move.S : DMA to a bank and back, with a refused descriptor
 * ========================================================================== */

#include "top.h"

#define UNIT_DMA        5
#define EV_DMA          5

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

task_a:
  li    a0, 3
  CLAIM(a0)

  /* System memory to bank 3 */
  LOAD_DESC(0, 0x00)
  LOAD_PARAM(0x20)
  ISSUE(UNIT_DMA, 0, 0, 1)
  li    a0, 1 << UNIT_DMA
  VWAIT(a0)
  VRESC(s1, 0, 0)
  VRES(s2, 1, 0)
  STORE_MBOX(1, s1)
  STORE_MBOX(2, s2)

  /* Refused: address not a multiple of 16 */
  LOAD_DESC(0, 0x08)
  LOAD_PARAM(0x28)
  ISSUE(UNIT_DMA, 0, 2, 1)

  /* Bank 3 back to another place, then the DMA event */
  LOAD_DESC(0, 0x08)
  LOAD_PARAM(0x24)
  ISSUE(UNIT_DMA, 0, 1, 1)
  li    a0, 1 << UNIT_DMA
  VWAIT(a0)
  li    a0, 1 << EV_DMA
  WAIT(a1, a0)
  VRESC(s1, 0, 1)
  VRES(s2, 1, 1)
  STORE_MBOX(3, s1)
  STORE_MBOX(4, s2)
  VRESC(s1, 0, 2)
  STORE_MBOX(5, s1)
  MARK(6, 1)
  PARK
