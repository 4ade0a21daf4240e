/* ============================================================================
 * owed_return.S : ring given away and back, packet group aborted in between
 * ========================================================================== */

#include "top.h"

#define RING            2

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(packet, helper, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Context 0, group 1, the packet group of channel 0. On the first detect it
 * gives the ring to group 2, waits until group 2 has given it back behind a
 * long job, then queues two jobs of its own on the ring and stops. After the
 * abort the next detect is a fresh packet, marked at MBOX + 8. */
packet:
  li    a0, 1 << EV_DETECT0
  WAIT(a1, a0)
  li    t0, RUNS
  lw    s1, 0(t0)
  addi  t1, s1, 1
  sw    t1, 0(t0)
  bnez  s1, fresh

  li    a0, 3
  CLAIM(a0)
  li    a0, RING
  li    a1, 2
  GIVE(a0, a1)
  li    a0, 1
  POST(a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)

  /* DOT of the ring against bank 3, twice, behind the give back */
  li    a2, 64 << 21
  li    t0, (1023 << 10) | (RING << 20)
  SETDESC(0, a2, t0)
  li    t0, (1023 << 10) | (3 << 20)
  SETDESC(1, a2, t0)
  li    t0, 14
  SETPARAM(0, t0)
  ISSUE(UNIT_CMAC0, OP_DOT, 0, 3)
  ISSUE(UNIT_CMAC0, OP_DOT, 1, 3)
  MARK(1, 1)
  PARK

fresh:
  MARK(2, 1)
  PARK

/* Context 1, group 2: a VMUL of 1,024 words from the ring into bank 6, then
 * the ring back to group 1 behind it */
helper:
  li    a0, 5
  CLAIM(a0)
  li    a0, 6
  CLAIM(a0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    a2, 0
  li    t0, (1023 << 10) | (RING << 20)
  SETDESC(0, a2, t0)
  li    t0, (1023 << 10) | (5 << 20)
  SETDESC(1, a2, t0)
  li    t0, (1023 << 10) | (6 << 20) | (1 << 27)
  SETDESC(2, a2, t0)
  li    t0, 14
  SETPARAM(0, t0)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, RING
  li    a1, 1
  GIVE(a0, a1)
  li    a0, 0
  POST(a0)
  MARK(3, 1)
  PARK
