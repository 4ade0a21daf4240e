/* ============================================================================
 * abort_all.S : every context holding banks when all groups fail together
 * ========================================================================== */

#include "top.h"

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(worker, worker, worker, worker, holder, holder, holder, holder)

/* Context c (0 to 3) owns banks 3c, 3c+1 and 3c+2 and runs VMUL jobs of 256
 * words on CMAC0 from the first two into the third, without end. */
worker:
  .insn i 0x73, 2, s0, x0, -236     /* csrr s0, mhartid */
  slli  s1, s0, 1
  add   s1, s1, s0
  li    s6, 1 << UNIT_CMAC0

  mv    a0, s1
  CLAIM(a0)
  addi  a0, s1, 1
  CLAIM(a0)
  addi  a0, s1, 2
  CLAIM(a0)

  li    a2, 256 << 21
  li    t0, 1023 << 10
  slli  t1, s1, 20
  or    a3, t0, t1
  li    t2, 1 << 20
  add   a5, a3, t2
  add   a6, a5, t2
  li    t3, 1 << 27
  or    a6, a6, t3
  SETDESC(0, a2, a3)
  SETDESC(1, a2, a5)
  SETDESC(2, a2, a6)
  li    t0, 14
  SETPARAM(0, t0)

1:
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  ISSUE(UNIT_CMAC0, OP_VMUL, 1, 7)
  VWAIT(s6)
  YIELD
  j     1b

/* Context c (4 to 7) owns bank c + 8 and waits for a post */
holder:
  .insn i 0x73, 2, s0, x0, -236     /* csrr s0, mhartid */
  addi  a0, s0, 8
  CLAIM(a0)
  li    t0, 1 << EV_SW
2:
  WAIT(t1, t0)
  YIELD
  j     2b
