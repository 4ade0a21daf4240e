// =============================================================================
// muldiv.S : M extension corner values and divider dependences
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s11, results
  li    a0, 0x80000000
  li    a1, -1
  li    a2, 0
  li    a3, 7
  li    a4, -13
  li    a5, 0x7fffffff

  // Multiplies, back to back and dependent
  mul    t0, a4, a3
  mulh   t1, a0, a1
  mulhsu t2, a4, a5
  mulhu  t3, a0, a1
  mul    t4, t0, t0
  add    s0, t4, t3
  mulh   s1, a5, a5
  sw     s0, 0(s11)
  sw     s1, 4(s11)

  // Divide by zero and overflow
  div    t0, a3, a2
  divu   t1, a3, a2
  rem    t2, a4, a2
  remu   t3, a4, a2
  div    t4, a0, a1
  rem    s0, a0, a1
  sw     t0, 8(s11)
  sw     s0, 12(s11)

  // Signs
  div    t0, a4, a3
  rem    t1, a4, a3
  divu   t2, a4, a3
  remu   t3, a4, a3
  div    t4, a3, a4
  rem    s0, a3, a4

  // Independent work while a divide runs, then its use
  div    s1, a5, a3
  addi   a6, a3, 1
  addi   a7, a6, 1
  mul    s2, a6, a7
  add    s3, s1, s2
  sw     s3, 16(s11)

  // Write after a pending divide
  divu   s4, a5, a3
  li     s4, 3
  add    s5, s4, s4
  sw     s5, 20(s11)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
results:
  .space 32
