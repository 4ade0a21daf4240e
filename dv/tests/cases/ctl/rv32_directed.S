// =============================================================================
// rv32_directed.S : RV32I forwarding, branches, jumps, loads and stores
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  // ALU and forwarding chains
  li    a0, 0x12345678
  addi  a1, a0, -1
  add   a2, a1, a0
  sub   a3, a2, a1
  xor   a4, a3, a2
  or    a5, a4, a1
  and   s0, a5, a0
  sll   s1, a0, a1
  srl   t0, a0, a1
  sra   t1, a2, a1
  slt   t2, a1, a2
  sltu  t3, a2, a1
  slti  t4, a3, -5
  sltiu s2, a3, 5
  xori  s3, a4, 0x7ff
  ori   s4, a5, -2048
  andi  s5, s0, 0x0f0
  slli  s6, s1, 7
  srli  s7, t0, 13
  srai  s8, t1, 31
  lui   s9, 0xfedcb
  auipc s10, 0x3

  // Loads and stores of every size
  la    s11, buffer
  sw    a0, 0(s11)
  sh    a1, 4(s11)
  sh    a2, 6(s11)
  sb    a3, 8(s11)
  sb    a4, 9(s11)
  sb    a5, 10(s11)
  sb    s0, 11(s11)
  lw    t0, 0(s11)
  lh    t1, 4(s11)
  lhu   t2, 6(s11)
  lb    t3, 8(s11)
  lbu   t4, 9(s11)
  lb    a0, 10(s11)
  lw    a1, 8(s11)
  add   a2, a1, t0
  lw    a3, 4(s11)
  sw    a3, 12(s11)
  lw    a4, 12(s11)
  sb    a4, 13(s11)
  lw    a5, 12(s11)

  // Branches, taken and not taken
  li    a0, 5
  li    a1, -3
  beq   a0, a1, 1f
  addi  a2, a2, 1
1:
  bne   a0, a1, 2f
  addi  a2, a2, 2
2:
  blt   a1, a0, 3f
  addi  a2, a2, 4
3:
  bge   a1, a0, 4f
  addi  a2, a2, 8
4:
  bltu  a1, a0, 5f
  addi  a2, a2, 16
5:
  bgeu  a1, a0, 6f
  addi  a2, a2, 32
6:
  // Count down loop
  li    t0, 10
  li    t1, 0
7:
  add   t1, t1, t0
  addi  t0, t0, -1
  bnez  t0, 7b

  // Calls
  jal   ra, leaf
  la    t2, leaf
  jalr  ra, 0(t2)
  mv    s0, a0
  j     8f
  addi  s0, s0, 99
8:
  sw    s0, 16(s11)
  sw    t1, 20(s11)
  TEST_END

leaf:
  addi  a0, a0, 7
  ret

  TOHOST_SECTION

  .data
  .align 4
buffer:
  .space 64
