// =============================================================================
// mul_hazard.S : multiply operands and results at distances 0 to 4
// =============================================================================

#include "ak_test.h"

// d independent instructions between a producer and its consumer
#define GAP(d) .rept d; addi t6, t6, 1; .endr

// Producer of an operand, then a multiply reading it
#define INTO_MUL(d, op)       \
  addi  a1, a1, 0x123;        \
  GAP(d);                     \
  op    a2, a1, a3;           \
  op    a4, a3, a1;           \
  addi  a5, a5, 0x35;         \
  GAP(d);                     \
  op    a6, a5, a5;           \
  add   s0, s0, a2;           \
  add   s0, s0, a4;           \
  add   s0, s0, a6

// Multiply, then a consumer of its result
#define FROM_MUL(d, op)       \
  op    a2, a1, a3;           \
  GAP(d);                     \
  add   s1, s1, a2;           \
  op    a4, a1, a5;           \
  GAP(d);                     \
  op    a6, a4, a3;           \
  add   s1, s1, a6

// Load, then a multiply reading it
#define LOAD_MUL(d)           \
  lw    a1, 0(s11);           \
  GAP(d);                     \
  mul   a2, a1, a3;           \
  add   s2, s2, a2;           \
  sw    a2, 0(s11)

// Divide, then a multiply reading the quotient
#define DIV_MUL(d)            \
  divu  a4, a5, a3;           \
  GAP(d);                     \
  mul   a2, a4, a3;           \
  add   s2, s2, a2

  .section .text.init
  .globl _start
_start:
  la    s11, results
  li    a1, 0x12345678
  li    a3, -7
  li    a5, 0x7fff0001
  li    s0, 0
  li    s1, 0
  li    s2, 0

  INTO_MUL(0, mul)
  INTO_MUL(1, mul)
  INTO_MUL(2, mul)
  INTO_MUL(3, mul)
  INTO_MUL(4, mul)
  INTO_MUL(0, mulh)
  INTO_MUL(1, mulhsu)
  INTO_MUL(2, mulhu)
  INTO_MUL(3, mulh)
  INTO_MUL(4, mulhsu)

  FROM_MUL(0, mul)
  FROM_MUL(1, mulh)
  FROM_MUL(2, mulhsu)
  FROM_MUL(3, mulhu)
  FROM_MUL(4, mul)

  sw    a2, 0(s11)
  LOAD_MUL(0)
  LOAD_MUL(1)
  LOAD_MUL(2)
  LOAD_MUL(3)
  LOAD_MUL(4)

  DIV_MUL(0)
  DIV_MUL(1)
  DIV_MUL(2)
  DIV_MUL(3)
  DIV_MUL(4)

  // Compressed producers at both alignments
  c.addi a1, 5
  mul   a2, a1, a1
  c.addi a1, 3
  c.nop
  mul   a2, a2, a1
  c.mv  a4, a2
  mul   a4, a4, a2

  // A branch target right behind the producer
  addi  a1, a1, 9
  beqz  x0, 1f
  addi  a1, a1, 1
1:
  mul   a2, a1, a1
  add   s2, s2, a2

  sw    s0, 4(s11)
  sw    s1, 8(s11)
  sw    s2, 12(s11)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
results:
  .word 0x5a5a0001, 0, 0, 0
