// =============================================================================
// mul_yield_loop.S : yields ending hardware loops behind interlocked multiplies
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, results
  li    a1, 3
  li    a3, 0x10001

  // Multiply waiting on the instruction before, then the yield at the end
  li    t1, 5
  li    a0, 1
  LOOP_BEGIN(0, 6, alu_last, alu_first)
  addi  a1, a1, 3
  mul   a0, a0, a1
alu_last:
  YIELD
  LOOP_END(0, alu_first)
  sw    a0, 0(s0)

  // Multiply on a load, its product stored, then the yield
  li    t1, 4
  sw    a1, 24(s0)
  LOOP_BEGIN(0, 6, load_last, load_first)
  lw    a2, 24(s0)
  mul   a2, a2, a3
  sw    a2, 24(s0)
load_last:
  YIELD
  LOOP_END(0, load_first)
  lw    a2, 24(s0)
  sw    a2, 4(s0)

  // Inner loop of one multiply, the outer loop ending on a yield
  li    t0, 3
  li    a0, 2
  LOOP_BEGIN(0, 5, outer_last, outer_first)
  li    t1, 3
  LOOP_BEGIN(1, 6, inner_last, inner_first)
inner_last:
  mul   a0, a0, a1
  LOOP_END(1, inner_first)
  mulhu a4, a0, a3
outer_last:
  YIELD
  LOOP_END(0, outer_first)
  sw    a0, 8(s0)
  sw    a4, 12(s0)

  // Body of a multiply and the yield, read after the loop
  li    t1, 6
  LOOP_BEGIN(0, 6, two_last, two_first)
  mul   a0, a0, a0
two_last:
  YIELD
  LOOP_END(0, two_first)
  add   a5, a0, a1
  sw    a5, 16(s0)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
results:
  .word 0, 0, 0, 0, 0, 0, 0
