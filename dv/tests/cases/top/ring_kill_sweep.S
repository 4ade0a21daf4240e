/* ============================================================================
 * ring_kill_sweep.S : ring returned under a held trigger, own abort swept
 * ========================================================================== */

#include "top.h"

#define RING            2
#define DELAY           (CFG + 0x20)
#define MODE            (CFG + 0x28)
#define BLOCK_SHIFT     7

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(packet, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1, the packet group of channel 0. Each detect is counted
 * at MBOX + 4. When posted it releases the ring and, with MODE 0, aborts its
 * own group DELAY instructions later, through one of the fixed blocks below,
 * so the release and the abort are never split by a jump. With MODE 1 it
 * only releases the ring and waits for the next detect, and the testbench
 * places a deadline miss instead. */
packet:
  li    a0, 1 << EV_DETECT0
  WAIT(a1, a0)
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  s1, s1, 1
  sw    s1, 0(t0)
  STORE_MBOX(1, s1)

  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    t0, MODE
  lw    t1, 0(t0)
  beqz  t1, 1f
  li    a0, RING
  RELEASE(a0)
  j     packet

1:
  li    t0, DELAY
  lw    t1, 0(t0)
  slli  t1, t1, BLOCK_SHIFT
  la    t2, blocks
  add   t2, t2, t1
  li    a0, RING
  li    a2, 1
  jr    t2

/* Block d: release, d no-ops, abort */
  .option push
  .option norvc
  .balign 1 << BLOCK_SHIFT
blocks:
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .balign 1 << BLOCK_SHIFT
  RELEASE(a0)
  .rept \delay
  nop
  .endr
  ABORT(a2)
  PARK
  .endr
  .option pop
