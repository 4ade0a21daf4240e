// =============================================================================
// mul_edges.S : interlocked multiplies beside a returning quotient
// =============================================================================

#include "ak_test.h"

// Chain of dependent multiplies, each waiting two cycles for the one before
#define MUL_CHAIN             \
  .rept 24;                   \
  addi  a1, a1, 3;            \
  mul   a1, a1, a3;           \
  .endr

// A divide, then dependent multiplies until its quotient returns, with the
// quotient read by a multiply behind an ALU producer of the other operand
#define DIV_UNDER_MUL(pad)    \
  divu  a4, a5, a3;           \
  .rept pad;                  \
  addi  t6, t6, 1;            \
  .endr;                      \
  MUL_CHAIN;                  \
  addi  a1, a1, 1;            \
  mul   a2, a1, a4;           \
  add   s0, s0, a2;           \
  add   s0, s0, a1

  .section .text.init
  .globl _start
_start:
  la    s11, results
  li    a1, 0x12345
  li    a3, 0x10003
  li    a5, 0x7ffff001
  li    s0, 0
  li    s1, 0

  DIV_UNDER_MUL(0)
  DIV_UNDER_MUL(1)
  DIV_UNDER_MUL(2)
  DIV_UNDER_MUL(3)

  // Divide into a register that a waiting multiply then writes
  divu  a2, a5, a3
  addi  a1, a1, 7
  mul   a6, a1, a1
  mul   a2, a6, a1
  add   s1, s1, a2

  // Both operands from the instruction before, and from a load
  mul   a1, a1, a1
  mul   a1, a1, a1
  sw    a1, 4(s11)
  lw    a6, 4(s11)
  mul   a6, a6, a6
  lw    a7, 4(s11)
  mul   a2, a6, a7
  add   s1, s1, a2

  sw    s0, 8(s11)
  sw    s1, 12(s11)
  TEST_END

  TOHOST_SECTION

  .data
  .align 4
results:
  .word 0x5a5a0002, 0, 0, 0
