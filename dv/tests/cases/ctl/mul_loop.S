// =============================================================================
// mul_loop.S : multiplies as the last instruction of hardware loops
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  la    s0, results
  li    a1, 3
  li    a3, 0x10001

  // One-instruction body, each multiply reads the one before
  li    t1, 7
  li    a0, 1
  LOOP_BEGIN(0, 6, self_last, self_first)
self_last:
  mul   a0, a0, a1
  LOOP_END(0, self_first)
  sw    a0, 0(s0)

  // The loop start reads the multiply at the end
  li    t1, 6
  li    a0, 5
  li    a2, 0
  LOOP_BEGIN(0, 6, start_last, start_first)
  add   a2, a2, a0
  addi  a1, a1, 3
start_last:
  mul   a0, a1, a0
  LOOP_END(0, start_first)
  sw    a2, 4(s0)
  sw    a0, 8(s0)

  // The multiply at the start reads the producer at the end
  li    t1, 5
  li    a1, 11
  li    a2, 0
  LOOP_BEGIN(0, 6, prod_last, prod_first)
  mulh  a4, a1, a3
  mul   a5, a1, a1
  add   a2, a2, a4
  add   a2, a2, a5
prod_last:
  addi  a1, a1, 0x101
  LOOP_END(0, prod_first)
  sw    a2, 12(s0)

  // Inner loop ends on a multiply, the outer loop end reads it
  li    t0, 3
  li    a0, 2
  li    a2, 0
  LOOP_BEGIN(0, 5, outer_last, outer_first)
  li    t1, 4
  LOOP_BEGIN(1, 6, inner_last, inner_first)
  addi  a0, a0, 1
inner_last:
  mulhu a4, a0, a3
  LOOP_END(1, inner_first)
outer_last:
  add   a2, a2, a4
  LOOP_END(0, outer_first)
  sw    a2, 16(s0)

  // A yield right after the loop, with the last product still in flight
  li    t1, 3
  LOOP_BEGIN(0, 6, yield_last, yield_first)
  addi  a1, a1, 1
yield_last:
  mul   a0, a1, a1
  LOOP_END(0, yield_first)
  YIELD
  sw    a0, 20(s0)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
results:
  .word 0, 0, 0, 0, 0, 0
