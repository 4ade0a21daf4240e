/* ============================================================================
 * latency.S : yields handing over to a job issue
 * ========================================================================== */

#include "top.h"

#define REL     0x00100000
#define PAD     nop; nop; nop; nop; nop

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_a, task_b, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* The context that rearmed last has the latest deadline, so each yield below
 * hands the controller to the other context when that one is READY. */
task_a:
  li    s5, REL
a_loop:
  REARM(s5)
  PAD
  .balign 4
  YIELD
  REARM(s5)
  PAD
  .balign 4
  c.nop
  YIELD
  j     a_loop

task_b:
  li    s0, MBOX
  li    s5, REL
  li    s6, 1 << UNIT_CMAC0
  li    s7, 0
  li    s8, 8
  li    a0, 6
  CLAIM(a0)
  li    a0, 7
  CLAIM(a0)
  li    a1, CFG
  lw    a2, 0(a1)
  lw    a3, 4(a1)
  lw    a4, 8(a1)
  lw    a5, 12(a1)
  SETDESC(0, a2, a3)
  SETDESC(1, a4, a5)
  SETPARAM(0, x0)

b_loop:
  REARM(s5)
  PAD
  .balign 4
  YIELD
  ISSUE(UNIT_CMAC0, OP_DOT, 0, 3)
  VWAIT(s6)
  REARM(s5)
  PAD
  .balign 4
  c.nop
  YIELD
  ISSUE(UNIT_CMAC0, OP_DOT, 1, 3)
  VWAIT(s6)
  addi  s7, s7, 1
  sw    s7, 0(s0)
  blt   s7, s8, b_loop
  PARK
