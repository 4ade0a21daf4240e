// =============================================================================
// instret.S : retired-instruction count read back to back and across events
// =============================================================================

#include "ak_test.h"

#define CLAIM(rs) .insn r 0x0B, 1, 0, x0, rs, x0

// The count difference between two reads must be the instructions between
#define CHECK(first, second, count) \
  sub   t0, second, first;         \
  li    t6, count;                 \
  bne   t0, t6, fail

  .section .text.init
  .globl _start
_start:
  la    s0, result

  // Back to back, so each read sees the count change of the one before
  rdinstret a0
  rdinstret a1
  rdinstret a2
  CHECK(a0, a1, 1)
  CHECK(a1, a2, 1)

  // Two, then three, instructions apart
  rdinstret a0
  addi  t1, t1, 1
  rdinstret a1
  addi  t1, t1, 1
  addi  t1, t1, 1
  rdinstret a2
  CHECK(a0, a1, 2)
  CHECK(a1, a2, 3)

  // Across a divide, a multiply and its dependent
  li    a5, 1000
  li    a6, 7
  rdinstret a0
  divu  a3, a5, a6
  rdinstret a1
  mul   a4, a3, a6
  add   a4, a4, a3
  rdinstret a2
  CHECK(a0, a1, 2)
  CHECK(a1, a2, 3)

  // Across yields, while the other context counts its own
  rdinstret a0
  YIELD
  rdinstret a1
  YIELD
  YIELD
  rdinstret a2
  CHECK(a0, a1, 2)
  CHECK(a1, a2, 3)

  // A bank store retried until the claim is served is counted once
  li    t2, 2
  li    s1, 0x82040
  CLAIM(t2)
  rdinstret a0
  sw    a0, 0(s1)
  rdinstret a1
  lw    a3, 0(s1)
  addi  a3, a3, 1
  rdinstret a2
  CHECK(a0, a1, 2)
  CHECK(a1, a2, 3)

  // Within each iteration of a hardware loop
  li    t3, 4
  LOOP_BEGIN(0, 28, loop_last, loop_first)
  rdinstret a0
  addi  a3, a3, 1
  rdinstret a1
  CHECK(a0, a1, 2)
loop_last:
  addi  a3, a3, 1
  LOOP_END(0, loop_first)

  // High half
  rdinstreth a2
  bnez  a2, fail

  li    t5, 1
  sw    t5, 0(s0)
  TEST_END

fail:
  li    t5, 0xbad
  sw    t5, 0(s0)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
result:
  .word 0
