/* ============================================================================
 * bounds_miss.S : bounds fault and deadline miss beside another group
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(task_f, task_n, task_m, idle, idle, idle, idle, idle)

idle:
  PARK

/* f: an FFT whose work bank window is too small */
task_f:
  li    a0, 1
  CLAIM(a0)
  li    a0, 2
  CLAIM(a0)
  LOAD_DESC(0, 0x00)
  LOAD_DESC(1, 0x08)
  LOAD_PARAM(0x18)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  ISSUE(UNIT_CMAC0, OP_FFT, 0, 3)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  MARK(9, 1)
  PARK

/* n: two long VMULs, one before and one after the abort of f */
task_n:
  li    a0, 3
  CLAIM(a0)
  li    a0, 4
  CLAIM(a0)
  li    a0, 5
  CLAIM(a0)
  li    a0, 6
  CLAIM(a0)
  LOAD_DESC(0, 0x20)
  LOAD_DESC(1, 0x28)
  LOAD_DESC(2, 0x30)
  LOAD_PARAM(0x38)
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  li    a0, 0
  POST(a0)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 0)
  STORE_MBOX(0, t0)
  li    a0, 1 << EV_SW
  WAIT(a1, a0)
  li    t0, 6
  slli  t0, t0, 20
  li    t3, CFG + 0x34
  lw    t5, 0(t3)
  li    t6, 0x0F00000
  not   t6, t6
  and   t5, t5, t6
  or    t5, t5, t0
  lw    t4, -4(t3)
  SETDESC(2, t4, t5)
  ISSUE(UNIT_CMAC0, OP_VMUL, 1, 7)
  li    a0, 1 << UNIT_CMAC0
  VWAIT(a0)
  VRESC(t0, 0, 1)
  STORE_MBOX(1, t0)
  MARK(2, 1)
  PARK

/* m: arms a short deadline and never marks it done */
task_m:
  li    a0, 400
  REARM(a0)
  li    s1, 0
1:
  addi  s1, s1, 1
  YIELD
  j     1b
