// =============================================================================
// rvc_directed.S : compressed instructions at both alignments
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  c.li    a0, 21
  c.li    a1, -7
  c.addi  a0, 3
  c.mv    a2, a0
  c.add   a2, a1
  c.sub   a2, a1
  c.xor   a2, a0
  c.or    a2, a1
  c.and   a2, a0
  c.andi  a2, 12
  c.slli  a2, 3
  c.srli  a2, 1
  c.srai  a1, 2
  c.lui   a3, 0x1f
  la      sp, stack_top
  c.addi16sp sp, -32
  c.addi4spn a4, sp, 8
  c.swsp  a0, 4(sp)
  c.lwsp  a5, 4(sp)
  c.sw    a1, 0(a4)
  c.lw    s0, 0(a4)
  addi    s1, s0, 1
  c.beqz  a2, 1f
  c.addi  s1, 5
1:
  c.bnez  a2, 2f
  c.addi  s1, 9
2:
  c.jal   leaf
  la      t0, leaf
  c.jalr  t0
  c.j     3f
  c.addi  s1, 1
3:
  // A 32-bit instruction at a halfword address
  c.nop
  addi    s1, s1, 100
  lui     t1, 0x12345
  c.nop
  sw      s1, 0(sp)
  lw      t2, 0(sp)
  TEST_END

leaf:
  c.addi  s1, 2
  c.jr    ra

  TOHOST_SECTION

  .data
  .align 4
stack:
  .space 64
stack_top:
