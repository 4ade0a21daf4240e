# =============================================================================
# branch.S : branches, jumps and calls
# =============================================================================

#include "common.inc"

  .section .text.init
  .globl _start
_start:
  li    sp, 0x12000
  li    s0, 0
  li    a0, -5
  li    a1, 5

  # each condition taken and not taken
  beq   a0, a0, 1f
  addi  s0, s0, 1
1:
  beq   a0, a1, 2f
  addi  s0, s0, 2
2:
  bne   a0, a1, 3f
  addi  s0, s0, 4
3:
  blt   a0, a1, 4f
  addi  s0, s0, 8
4:
  bge   a0, a1, 5f
  addi  s0, s0, 16
5:
  bltu  a0, a1, 6f
  addi  s0, s0, 32
6:
  bgeu  a0, a1, 7f
  addi  s0, s0, 64
7:

  # calls through jal and jalr
  li    a0, 10
  call  fib
  mv    s1, a0
  la    t0, square
  li    a0, 12
  jalr  ra, 0(t0)
  mv    s2, a0
  la    t0, table
  lw    t1, 4(t0)
  jalr  ra, t1, 0
  mv    s3, a0

  # a jump back over a counted loop
  li    t2, 0
  li    t3, 5
8:
  addi  t2, t2, 3
  addi  t3, t3, -1
  bgtz  t3, 8b

  STOP

# recursive Fibonacci
fib:
  li    t0, 2
  blt   a0, t0, 9f
  addi  sp, sp, -12
  sw    ra, 0(sp)
  sw    a0, 4(sp)
  addi  a0, a0, -1
  call  fib
  sw    a0, 8(sp)
  lw    a0, 4(sp)
  addi  a0, a0, -2
  call  fib
  lw    t1, 8(sp)
  add   a0, a0, t1
  lw    ra, 0(sp)
  addi  sp, sp, 12
9:
  ret

square:
  mul   a0, a0, a0
  ret

seven:
  li    a0, 7
  ret

  .section .data
  .balign 4
table:
  .word square, seven
  TOHOST
