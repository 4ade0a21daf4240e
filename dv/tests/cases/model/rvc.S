# =============================================================================
# rvc.S : every RV32C instruction form
# =============================================================================

#include "common.inc"

  .section .text.init
  .globl _start
_start:
  li    sp, 0x11f00
  c.li  s0, 0
  c.li  s1, -32
  c.li  a0, 31
  c.lui a1, 0x1f
  c.lui a2, 0xfffe0
  c.addi a0, -1
  c.addi16sp sp, -64
  c.addi4spn a3, sp, 16
  c.addi4spn a4, sp, 1020
  c.nop

  # arithmetic on the compressed register set
  c.mv  a5, a1
  c.add a5, a0
  c.sub a5, s1
  c.xor a5, a2
  c.or  a5, a0
  c.and a5, a1
  c.andi a5, -3
  c.slli a5, 7
  c.srli a5, 3
  c.srai a2, 5
  c.mv  s0, a5

  # loads and stores
  c.swsp a5, 0(sp)
  c.swsp a2, 60(sp)
  c.lwsp a0, 0(sp)
  c.lwsp t0, 60(sp)
  c.mv  a4, sp
  c.sw  a0, 4(a4)
  c.sw  s1, 124(a4)
  c.lw  a3, 4(a4)
  c.lw  s0, 124(a4)

  # branches and jumps
  c.li  a0, 3
1:
  c.addi a0, -1
  c.bnez a0, 1b
  c.beqz a0, 2f
  c.li  a1, 9
2:
  c.j   3f
  c.li  a1, 10
3:
  c.jal 5f
  la    t0, 6f
  c.jalr t0
  c.addi16sp sp, 64
  STOP

5:
  c.li  a2, 11
  c.jr  ra
6:
  c.li  a3, 12
  c.jr  ra

  TOHOST
