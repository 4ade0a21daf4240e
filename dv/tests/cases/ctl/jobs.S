// =============================================================================
// jobs.S : job issue, full queue retry, fast start, result slots, events
// =============================================================================

#include "ak_test.h"

#define ISSUE(unit, op, slot, mask) .insn r 0x7B, unit, op, x##slot, x##mask, x0
#define VRES(rd, clear, word, slot) .insn r 0x0B, 2, (clear << 4) | (word << 2) | slot, rd, x0, x0
#define VWAIT(rs)                   .insn r 0x0B, 0, 2, x0, rs, x0
#define WAIT(rd, rs)                .insn r 0x0B, 0, 1, rd, rs, x0
#define CLAIM(rs)                   .insn r 0x0B, 1, 0, x0, rs, x0
#define GIVE(rs, group)             .insn r 0x0B, 1, 1, x0, rs, group
#define REARM(rs)                   .insn r 0x0B, 0, 5, x0, rs, x0
#define CHECK(reg, value)           li t6, value; bne reg, t6, fail

  .section .text.init
  .globl _start
_start:
  la    s0, result
  li    t1, 0
  li    t2, 0x00000000
  SETDESC(0, t1, t2)
  li    t2, 0x00100000
  SETDESC(1, t1, t2)
  li    a0, 10
  SETPARAM(0, a0)
  li    a1, 20
  SETPARAM(1, a1)
  nop
  nop

  // Six jobs back to back into a two-entry queue
  ISSUE(0, 5, 0, 3)
  li    a0, 11
  SETPARAM(0, a0)
  ISSUE(0, 6, 1, 3)
  li    a0, 12
  SETPARAM(0, a0)
  ISSUE(0, 7, 2, 3)
  li    a0, 13
  SETPARAM(0, a0)
  ISSUE(0, 8, 3, 3)
  li    a0, 14
  SETPARAM(0, a0)
  ISSUE(0, 9, 0, 3)
  li    a0, 15
  SETPARAM(0, a0)
  ISSUE(0, 10, 1, 3)
  li    t3, 1
  VWAIT(t3)

  // Slots 0 and 1 hold the later jobs
  VRES(a2, 0, 1, 0)
  CHECK(a2, 34)
  VRES(a2, 0, 2, 0)
  CHECK(a2, 9)
  VRES(a2, 0, 1, 1)
  CHECK(a2, 35)
  VRES(a2, 0, 1, 2)
  CHECK(a2, 32)
  VRES(a2, 0, 1, 3)
  CHECK(a2, 33)
  VRES(a2, 1, 0, 2)
  CHECK(a2, 0x80000000)
  VRES(a2, 0, 0, 2)
  CHECK(a2, 0)

  // Idle unit and quiet banks: fast start
  nop
  nop
  ISSUE(0, 11, 2, 3)

  // A claim in EX on the bank of the job in ID blocks fast start
  li    t2, 0x00800000
  SETDESC(2, t1, t2)
  li    t4, 8
  nop
  nop
  CLAIM(t4)
  ISSUE(0, 12, 3, 4)
  VWAIT(t3)
  VRES(a2, 0, 2, 3)
  CHECK(a2, 12)

  // Events
  POST(x0)
  li    t5, 0x80
  WAIT(a3, t5)
  CHECK(a3, 0x80)

  // Group operations
  li    t5, 2
  GIVE(t4, t5)
  li    t5, 1000
  REARM(t5)
  DONE
  li    t5, 5
  ABORT(t5)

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
