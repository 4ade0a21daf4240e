/* =============================================================================
 * mul_switch.S : multiply results across yields and hardware loops
 * ============================================================================= */

#include "ak_isa.h"

#define SCRATCH     0x10800
#define YIELDS      0x11F40
#define SIGNATURE   0x11F44
#define PEER_TURNS  0x11F48
#define PEER_SIG    0x11F4C
#define FINISHED    0x11F00

/* ============================================================================
 * Context 0
 * ============================================================================ */

/* Context 1 ranks first and waits for SW. The post goes six instructions
 * ahead of the yield, because a posted context becomes READY some cycles
 * after the post retires. */
.macro wake_peer before
  ak_post s5
  .rept 6 - \before
  addi  s9, s9, 1
  .endr
.endm

.macro use_rs1
  add   a2, a0, s2
.endm
.macro use_rs2
  sub   a2, s2, a0
.endm
.macro use_sdata
  sw    a0, 0x10(s0)
  lw    a2, 0x10(s0)
.endm
.macro use_beq
  li    a2, 1
  beq   a0, s1, 1f
  li    a2, 2
1:
.endm

/* Multiply, dist instructions, yield, then the use right after the resume */
.macro yield_case op, dist, kind
  li    t0, 0x9D2C5681 + 0x3331 * \dist
  li    t1, 0xF1E2D3C5 - 0x0777 * \dist
  \op   s1, t0, t1
  wake_peer \dist
  li    a0, 0x0BAD0BAD
  \op   a0, t0, t1
  .rept \dist
  addi  s9, s9, 1
  .endr
  ak_yield
  use_\kind
  add   s10, s10, a2
  addi  s11, s11, 1
.endm

.macro every_yield op
  .irp dist, 0, 1, 2
  .irp kind, rs1, rs2, sdata, beq
  yield_case \op, \dist, \kind
  .endr
  .endr
.endm

  .text
  .globl main
main:
  ak_csrr t0, 0xF14
  bnez  t0, peer

  li    s0, SCRATCH
  li    s2, 0x2468ACE1
  li    s5, 1
  li    s6, 0x00010003
  li    s9, 0
  li    s10, 0
  li    s11, 0

  every_yield mul
  every_yield mulh
  every_yield mulhsu
  every_yield mulhu

  /* The last instruction of a loop is a multiply, and the first body
   * instruction reads it across the back edge. Both levels, then the
   * multiply alone as the body, then both levels ending on it. */
  .option push
  .option norvc
  li    a0, 5
  li    t1, 4
inner_mul:
  ak_loop 1, t1, 12
  add   a2, a0, s2
  add   s10, s10, a2
inner_mul_last:
  mul   a0, a0, s6
  add   s10, s10, a0

  li    t1, 3
outer_mul:
  ak_loop 0, t1, 12
  xor   a2, s2, a0
  add   s10, s10, a2
outer_mul_last:
  mulhu a0, a0, s2
  sub   s10, s10, a0

  li    a0, 7
  li    t1, 6
alone_mul:
  ak_loop 0, t1, 4
alone_mul_last:
  mulh  a0, a0, s2
  add   s10, s10, a0

  li    a0, 9
  li    t0, 3
  li    t1, 2
shared_outer:
  ak_loop 0, t0, 20
shared_inner:
  ak_loop 1, t1, 16
  add   a2, a0, s10
  add   s10, s10, a2
  mulhsu a3, a2, s2
shared_last:
  mul   a0, a0, s6
  add   s10, s10, a0
  .option pop
  ak_loop_check inner_mul, inner_mul_last, 12
  ak_loop_check outer_mul, outer_mul_last, 12
  ak_loop_check alone_mul, alone_mul_last, 4
  ak_loop_check shared_outer, shared_last, 20
  ak_loop_check shared_inner, shared_last, 16

  /* A yield ends the loop with a multiply just before it, and the first
   * instruction after the resume, at the loop start, reads the product.
   * Inner level, outer level, and both levels on one yield. */
  .option push
  .option norvc
  li    a0, 11
  li    t0, 2
  li    t1, 3
yield_outer:
  ak_loop 0, t0, 92
yield_inner:
  ak_loop 1, t1, 44
  add   a2, a0, s2
  add   s10, s10, a2
  ak_post s5
  addi  s11, s11, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  mul   a0, a0, s6
yield_inner_last:
  ak_yield
  sub   a2, s2, a0
  add   s10, s10, a2
  ak_post s5
  addi  s11, s11, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  mulhu a0, a0, s2
yield_outer_last:
  ak_yield
  sw    a0, 0x14(s0)
  lw    a2, 0x14(s0)
  add   s10, s10, a2

  li    t0, 2
  li    t1, 2
yield_shared_outer:
  ak_loop 0, t0, 48
yield_shared_inner:
  ak_loop 1, t1, 44
  add   a2, a0, s2
  add   s10, s10, a2
  ak_post s5
  addi  s11, s11, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
  mulh  a0, a0, s2
yield_shared_last:
  ak_yield
  .option pop
  ak_loop_check yield_outer, yield_outer_last, 92
  ak_loop_check yield_inner, yield_inner_last, 44
  ak_loop_check yield_shared_outer, yield_shared_last, 48
  ak_loop_check yield_shared_inner, yield_shared_last, 44
  add   a2, a0, s2
  add   s10, s10, a2

  li    t0, YIELDS
  sw    s11, 0(t0)
  li    t0, SIGNATURE
  sw    s10, 0(t0)
  li    t0, FINISHED
  li    t1, 2
  sw    t1, 0(t0)
  li    a0, 0
  ret

/* ============================================================================
 * Context 1
 * ============================================================================ */

/* Waits on a0, the register that context 0 has just multiplied into, so
 * that its first instruction after each switch reads the same register
 * number. Its own multiply into a0 ends each turn, read by the wait. */
peer:
  li    a0, AK_EV_SW
  li    s4, 1
  li    s3, 0x5A5A0F0F
  li    s8, 0
  li    s10, 0
  li    a4, PEER_TURNS
  li    a5, PEER_SIG
1:
  ak_wait t2, a0
  add   a3, a0, s3
  add   s10, s10, a3
  mulhu a1, a3, s3
  add   s10, s10, a1
  addi  s8, s8, 1
  sw    s8, 0(a4)
  sw    s10, 0(a5)
  mul   a0, a0, s4
  j     1b
