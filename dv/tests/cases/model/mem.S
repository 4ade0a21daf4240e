# =============================================================================
# mem.S : loads and stores of every width and sign
# =============================================================================

#include "common.inc"

  .section .text.init
  .globl _start
_start:
  la    s0, buffer
  li    a0, 0x8091a2b3
  sw    a0, 0(s0)
  li    a1, 0xc4d5e6f7
  sw    a1, 4(s0)

  # loads of each width
  lb    t0, 0(s0)
  lb    t1, 1(s0)
  lb    t2, 2(s0)
  lb    t3, 3(s0)
  lbu   t4, 3(s0)
  lh    t5, 0(s0)
  lh    t6, 2(s0)
  lhu   a2, 2(s0)
  lhu   a3, 6(s0)
  lw    a4, 4(s0)

  # stores of each width
  sb    a0, 8(s0)
  sb    a1, 9(s0)
  sb    a0, 10(s0)
  sb    a1, 11(s0)
  lw    a5, 8(s0)
  sh    a0, 12(s0)
  sh    a1, 14(s0)
  lw    a6, 12(s0)
  sw    zero, 16(s0)
  sh    a0, 18(s0)
  lw    a7, 16(s0)

  # negative offsets and a walk over the buffer
  addi  s1, s0, 64
  sw    a0, -4(s1)
  lw    t0, -4(s1)
  li    t1, 16
  mv    t2, s0
  li    t3, 0
1:
  lbu   t4, 0(t2)
  add   t3, t3, t4
  sb    t3, 32(t2)
  addi  t2, t2, 1
  addi  t1, t1, -1
  bnez  t1, 1b
  lw    t5, 32(s0)
  lw    t6, 44(s0)

  STOP

  .section .data
  .balign 4
buffer:
  .space 128
  TOHOST
