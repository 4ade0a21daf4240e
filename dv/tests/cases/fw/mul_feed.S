/* =============================================================================
 * mul_feed.S : multiply operands produced at distances 0 to 4
 * ============================================================================= */

#include "ak_isa.h"

#define SCRATCH     0x10800
#define CASES       0x11F40
#define SIGNATURE   0x11F44
#define FINISHED    0x11F00

/* ============================================================================
 * Producers of t3, each from registers set before the case
 * ============================================================================ */

.macro make_alu
  xor   t3, s2, s3
.endm

.macro make_cmv
  c.mv  t3, s3
.endm

.macro make_load
  lw    t3, 0x20(s0)
.endm

.macro make_csr
  ak_csrr t3, 0xC02
.endm

.macro make_mul
  mulhsu t3, s3, s2
.endm

.macro make_div
  div   t3, s2, s4
.endm

/* ============================================================================
 * Cases: t3 feeds rs1, rs2 or both of the multiply
 * ============================================================================ */

.macro one_case op, kind, slot, dist
  li    a0, 0x0BAD0BAD
  addi  s2, s2, 0x123
  make_\kind
  .rept \dist
  addi  s9, s9, 1
  .endr
  .ifc \slot, rs1
  \op   a0, t3, s5
  .endif
  .ifc \slot, rs2
  \op   a0, s6, t3
  .endif
  .ifc \slot, both
  \op   a0, t3, t3
  .endif
  add   s10, s10, a0
  addi  s11, s11, 1
.endm

.macro every_distance op, kind, slot
  .irp dist, 0, 1, 2, 3, 4
  one_case \op, \kind, \slot, \dist
  .endr
.endm

.macro every_producer op
  .irp kind, alu, cmv, load, csr, mul, div
  every_distance \op, \kind, rs1
  every_distance \op, \kind, rs2
  .endr
  every_distance \op, alu, both
  every_distance \op, mul, both
.endm

  .text
  .globl main
main:
  li    s0, SCRATCH
  li    t0, 0xC0FFEE11
  sw    t0, 0x20(s0)
  li    s2, 0x7654321F
  li    s3, 0x8D2C4B6A
  li    s4, -7
  li    s5, 0xE5A3C1B9
  li    s6, 0x3B5D7F91
  li    s9, 0
  li    s10, 0
  li    s11, 0

  every_producer mul
  every_producer mulh
  every_producer mulhsu
  every_producer mulhu

  /* A chain of multiplies, each reading the one before */
  li    a0, 3
  .rept 24
  mul   a0, a0, s5
  mulh  a1, a0, s6
  mulhu a0, a1, a0
  mulhsu a1, a0, a1
  add   a0, a0, a1
  .endr
  add   s10, s10, a0

  li    t0, CASES
  sw    s11, 0(t0)
  li    t0, SIGNATURE
  sw    s10, 0(t0)
  li    t0, FINISHED
  li    t1, 2
  sw    t1, 0(t0)
  li    a0, 0
  ret
