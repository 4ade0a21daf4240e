/* ============================================================================
 * workers.S : four groups claiming, filling, computing, checking, releasing
 * ========================================================================== */

#include "top.h"

#define ITERATIONS      8

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(worker, worker, worker, worker, idle, idle, idle, idle)

idle:
  PARK

/* Context c owns banks 4c (input), 4c+1 (unity, filled by the testbench)
 * and 4c+2 (output), and moves 32(c+1) words per job. Its finished passes
 * (MBOX + 32 + 4c) and data errors (MBOX + 64 + 4c) survive aborts. */
worker:
  .insn i 0x73, 2, s0, x0, -236     /* csrr s0, mhartid */
  slli  s1, s0, 2
  slli  t0, s0, 2
  li    s2, MBOX
  add   s2, s2, t0
  addi  s4, s0, 1
  slli  s4, s4, 5
  li    s6, 1 << UNIT_CMAC0
  slli  s7, s1, 12
  li    t0, 0x80000
  add   s7, s7, t0

pass:
  lw    s3, 32(s2)
  li    t0, ITERATIONS
  bge   s3, t0, finish

  mv    a0, s1
  CLAIM(a0)
  addi  a0, s1, 1
  CLAIM(a0)
  addi  a0, s1, 2
  CLAIM(a0)

  /* Input word k: I = k + 16 pass + 64 c, Q = 3k + c, both 10 bits */
  li    t1, 0
1:
  slli  t2, s3, 4
  add   t2, t2, t1
  slli  t3, s0, 6
  add   t2, t2, t3
  andi  t2, t2, 0x3ff
  slli  t3, t1, 1
  add   t3, t3, t1
  add   t3, t3, s0
  andi  t3, t3, 0x3ff
  slli  t3, t3, 16
  or    t2, t2, t3
  slli  t3, t1, 2
  add   t3, t3, s7
  sw    t2, 0(t3)
  addi  t1, t1, 1
  blt   t1, s4, 1b

  /* VMUL of the input by unity into the output bank */
  slli  a2, s4, 21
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
  ISSUE(UNIT_CMAC0, OP_VMUL, 0, 7)
  VWAIT(s6)
  VRESC(t0, 0, 0)
  li    t1, 0x80000000
  beq   t0, t1, 2f
  lw    t2, 64(s2)
  addi  t2, t2, 1
  sw    t2, 64(s2)
2:

  /* Output word k must equal input word k */
  li    t1, 0
  li    t4, 0x2000
3:
  slli  t3, t1, 2
  add   t3, t3, s7
  lw    t5, 0(t3)
  add   t3, t3, t4
  lw    t6, 0(t3)
  beq   t5, t6, 4f
  lw    t2, 64(s2)
  addi  t2, t2, 1
  sw    t2, 64(s2)
4:
  addi  t1, t1, 1
  blt   t1, s4, 3b

  mv    a0, s1
  RELEASE(a0)
  addi  a0, s1, 1
  RELEASE(a0)
  addi  a0, s1, 2
  RELEASE(a0)
  addi  s3, s3, 1
  sw    s3, 32(s2)
  YIELD
  j     pass

finish:
  li    t0, 1
  sw    t0, 96(s2)
  PARK
