# =============================================================================
# sys_calu.S : a CALU job issued, waited for and read back, for the system run
# =============================================================================

#include "common.inc"

  .section .text.init
  .globl _start
_start:
  # claim banks 0, 1 and 2
  li    a0, 0
  .insn r 0x0b, 1, 0, x0, a0, x0
  li    a0, 1
  .insn r 0x0b, 1, 0, x0, a0, x0
  li    a0, 2
  .insn r 0x0b, 1, 0, x0, a0, x0

  # bank 0 word k = (k, k), bank 1 word k = (3, 2), k below 16
  li    t0, 0x80000
  li    t1, 0x81000
  li    t2, 0
  li    t3, 16
  li    t5, 0x00020003
1:
  slli  t4, t2, 16
  or    t4, t4, t2
  sw    t4, 0(t0)
  sw    t5, 0(t1)
  addi  t0, t0, 4
  addi  t1, t1, 4
  addi  t2, t2, 1
  blt   t2, t3, 1b

  # descriptors A, B and D of 16 words, D written
  li    a0, 0x02000000
  li    a1, 0x000ffc00
  .insn r 0x2b, 0, 0, x0, a0, a1
  li    a1, 0x001ffc00
  .insn r 0x2b, 0, 1, x0, a0, a1
  li    a1, 0x082ffc00
  .insn r 0x2b, 0, 2, x0, a0, a1

  # ADD on CALU into slot 0, wait for it and read the status word
  .insn r 0x7b, 2, 1, x0, x7, x0
  li    a0, 4
  .insn r 0x0b, 0, 2, x0, a0, x0
  .insn r 0x0b, 2, 0, a1, x0, x0
  la    t0, status
  sw    a1, 0(t0)
  STOP

  .section .data
status:
  .word 0
  TOHOST
