# =============================================================================
# alu.S : integer register and immediate operations
# =============================================================================

#include "common.inc"

  .section .text.init
  .globl _start
_start:
  # constants
  li    a0, 0x7fffffff
  li    a1, 0x80000000
  li    a2, -1
  li    a3, 0x12345678
  li    a4, 3
  li    a5, 33
  nop
  addi  x0, a3, 5

  # register forms
  add   s0, a0, a4
  sub   s1, a1, a4
  sll   s2, a3, a4
  sll   s3, a3, a5
  slt   s4, a1, a0
  slt   s5, a0, a1
  sltu  s6, a1, a0
  sltu  s7, a2, a4
  xor   s8, a3, a2
  srl   s9, a1, a4
  sra   s10, a1, a4
  sra   s11, a2, a5
  or    t0, a3, a4
  and   t1, a3, a2

  # immediate forms
  addi  t2, a0, 1
  addi  t3, a1, -1
  slti  t4, a2, 0
  sltiu t5, a2, -1
  sltiu t6, a4, 4
  xori  s0, a3, -1
  ori   s1, a3, 0x7ff
  andi  s2, a3, -2048
  slli  s3, a3, 31
  srli  s4, a2, 1
  srai  s5, a1, 31
  srai  s6, a3, 0

  # upper immediates
  lui   s7, 0xfffff
  lui   s8, 0x1
  auipc s9, 0
  auipc s10, 0x80000

  # chain
  li    t0, 0
  li    t1, 100
1:
  add   t0, t0, t1
  xor   t0, t0, t1
  srli  t2, t0, 3
  sub   t0, t0, t2
  addi  t1, t1, -1
  bnez  t1, 1b

  STOP
  TOHOST
