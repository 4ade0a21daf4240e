// =============================================================================
// handover.S : bank access waiting for a claim, register window access
// =============================================================================

#include "ak_test.h"

#define CLAIM(rs)         .insn r 0x0B, 1, 0, x0, rs, x0
#define RELEASE(rs)       .insn r 0x0B, 1, 2, x0, rs, x0
#define CHECK(reg, value) li t6, value; bne reg, t6, fail

  .section .text.init
  .globl _start
_start:
  la    s0, result
  li    t0, 2
  li    s1, 0x82040
  li    a0, 0x5a5a1234
  CLAIM(t0)
  sw    a0, 0(s1)
  lw    a1, 0(s1)
  addi  a2, a1, 1
  CHECK(a2, 0x5a5a1235)
  sw    a2, 4(s1)
  YIELD
  lw    a3, 4(s1)
  CHECK(a3, 0x5a5a1235)
  RELEASE(t0)

  // Register window word store and load
  li    t1, 0x20010
  li    t2, 0x1234abcd
  sw    t2, 0(t1)
  lw    t3, 0(t1)
  CHECK(t3, 0x1234abcd)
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
