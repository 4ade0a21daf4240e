# =============================================================================
# muldiv.S : multiply and divide with their corner operands
# =============================================================================

#include "common.inc"

  .section .text.init
  .globl _start
_start:
  la    s0, operands
  li    s1, 8
  la    s2, results

  # every pair of operands
  li    t0, 0
outer:
  slli  t2, t0, 2
  add   t2, s0, t2
  lw    a0, 0(t2)
  li    t1, 0
inner:
  slli  t3, t1, 2
  add   t3, s0, t3
  lw    a1, 0(t3)
  mul    a2, a0, a1
  mulh   a3, a0, a1
  mulhsu a4, a0, a1
  mulhu  a5, a0, a1
  div    a6, a0, a1
  divu   a7, a0, a1
  rem    t4, a0, a1
  remu   t5, a0, a1
  xor   t6, a2, a3
  xor   t6, t6, a4
  xor   t6, t6, a5
  add   t6, t6, a6
  add   t6, t6, a7
  sub   t6, t6, t4
  sub   t6, t6, t5
  sw    t6, 0(s2)
  addi  s2, s2, 4
  addi  t1, t1, 1
  blt   t1, s1, inner
  addi  t0, t0, 1
  blt   t0, s1, outer

  STOP

  .section .data
  .balign 4
operands:
  .word 0, 1, -1, 0x80000000, 0x7fffffff, 7, -7, 0x12345678
results:
  .space 256
  TOHOST
