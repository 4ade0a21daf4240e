/* ============================================================================
 * abort_yield.S : abort of a READY context just before a yield
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(idle, idle, task_z, idle, task_w, idle, idle, idle)

idle:
  PARK

/* z: counts its starts, then counts SW events */
task_z:
  li    s0, MBOX
  lw    t0, 16(s0)
  addi  t0, t0, 1
  sw    t0, 16(s0)
  li    s3, 1 << EV_SW
1:
  WAIT(a1, s3)
  lw    t0, 20(s0)
  addi  t0, t0, 1
  sw    t0, 20(s0)
  j     1b

/* w: wake z, then abort its group and yield with 0 to 3 instructions
 * between, while the pick still names z */
#define VARIANT(gap)    \
  POST(s5);             \
  jal   delay;          \
  ABORT(s6);            \
  gap;                  \
  YIELD;                \
  jal   settle

#define GAP0
#define GAP1    nop
#define GAP2    nop; nop
#define GAP3    nop; nop; nop

task_w:
  li    s5, 2
  li    s6, 3
  VARIANT(GAP0)
  VARIANT(GAP1)
  VARIANT(GAP2)
  VARIANT(GAP3)
  MARK(6, 1)
  PARK

delay:
  li    t0, 4
1:
  addi  t0, t0, -1
  bnez  t0, 1b
  ret

/* Let the abort finish, then wake the restarted z and let it run. The post
 * reaches the pick a few cycles later, so the yield waits for it. */
settle:
  li    t0, 40
1:
  addi  t0, t0, -1
  bnez  t0, 1b
  POST(s5)
  mv    s7, ra
  jal   delay
  YIELD
  jr    s7
