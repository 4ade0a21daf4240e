// =============================================================================
// mul_switch_a.S : multiplies and their operands on both sides of a yield
// =============================================================================

#include "ak_test.h"

#ifndef FIRST_VALUE
#define FIRST_VALUE  0x13572468
#define SECOND_VALUE -29
#endif

#define GAP(d) .rept d; addi t6, t6, 1; .endr

// Each side of a yield holds a producer and the other side its consumer.
// The other context writes the same registers with its own values.
#define ACROSS(d)             \
  mul   a2, a1, a3;           \
  GAP(d);                     \
  YIELD;                      \
  mul   a4, a2, a1;           \
  add   s0, s0, a4;           \
  addi  a1, a1, 0x77;         \
  GAP(d);                     \
  YIELD;                      \
  mul   a3, a1, a3;           \
  add   s0, s0, a3;           \
  mulhu a2, a3, a1;           \
  GAP(d);                     \
  YIELD;                      \
  add   s0, s0, a2

  .section .text.init
  .globl _start
_start:
  la    s11, results
  li    a1, FIRST_VALUE
  li    a3, SECOND_VALUE
  li    s0, 0
  li    t0, 3
1:
  ACROSS(0)
  ACROSS(1)
  ACROSS(2)
  ACROSS(3)
  ACROSS(4)
  sw    s0, 0(s11)
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
results:
  .word 0
