/* =============================================================================
 * mul_use.S : multiply results used at distances 0 to 4
 * ============================================================================= */

#include "ak_isa.h"

#define SCRATCH     0x10800
#define LOAD_WORD   0x10840
#define STORE_WORD  0x10850
#define STALE       0x10880
#define CASES       0x11F40
#define SIGNATURE   0x11F44
#define FINISHED    0x11F00

/* DOT job on CMAC0: A is bank 0, B is bank 1, eight words each */
#define DESC_A_W0   AK_DESC_W0(0, 1, 8)
#define DESC_A_W1   AK_DESC_W1(0, 1023, 0, AK_AM_LINEAR, AK_DIR_READ)
#define DESC_B_W0   AK_DESC_W0(0, 1, 8)
#define DESC_B_W1   AK_DESC_W1(0, 1023, 1, AK_AM_LINEAR, AK_DIR_READ)
#define DOT_SHIFT   2

/* ============================================================================
 * Operands
 * ============================================================================ */

/* Operands whose product is the given value: the low word for mul, with
 * 0xAAAAAAAB the inverse of 3, and the high word for the others */
.macro exact op, value
  .ifc \op, mul
  li    t0, ((\value) * 0xAAAAAAAB) & 0xFFFFFFFF
  li    t1, 3
  .else
  li    t0, (\value) << 2
  li    t1, 0x40000000
  .endif
.endm

/* Signed and unsigned interpretations differ for these operands */
.macro mixed op, dist
  li    t0, 0xF8A432EB + 0x1111 * \dist
  li    t1, 0x89ABCDEF - 0x0203 * \dist
.endm

/* ============================================================================
 * Uses of a0, each leaving a value in a2
 * ============================================================================ */

.macro setup_rs1 op, dist
  mixed \op, \dist
.endm
.macro use_rs1
  add   a2, a0, s2
.endm

.macro setup_rs2 op, dist
  mixed \op, \dist
.endm
.macro use_rs2
  sub   a2, s2, a0
.endm

.macro setup_cmv op, dist
  mixed \op, \dist
.endm
.macro use_cmv
  c.mv  a2, a0
.endm

.macro setup_load op, dist
  exact \op, LOAD_WORD
.endm
.macro use_load
  lw    a2, 0(a0)
.endm

.macro setup_sdata op, dist
  mixed \op, \dist
.endm
.macro use_sdata
  sw    a0, 0x10(s0)
  lw    a2, 0x10(s0)
.endm

.macro setup_saddr op, dist
  exact \op, STORE_WORD
.endm
.macro use_saddr
  sw    s2, 0(a0)
  lw    a2, STORE_WORD - SCRATCH(s0)
  sw    zero, STORE_WORD - SCRATCH(s0)
.endm

.macro setup_beq op, dist
  exact \op, 0x12344 + \dist
  li    s1, 0x12344 + \dist
.endm
.macro use_beq
  li    a2, 1
  beq   a0, s1, 1f
  li    a2, 2
1:
.endm

.macro setup_bne op, dist
  exact \op, 0x2468A - \dist
  li    s1, 0x2468A - \dist
.endm
.macro use_bne
  li    a2, 3
  bne   s1, a0, 1f
  li    a2, 4
1:
.endm

.macro setup_jalr op, dist
  la    t0, jump_target
  .ifc \op, mul
  srli  t0, t0, 1
  li    t1, 2
  .else
  slli  t0, t0, 2
  li    t1, 0x40000000
  .endif
.endm
.macro use_jalr
  jalr  ra, 0(a0)
.endm

.macro setup_csr op, dist
  mixed \op, \dist
.endm
.macro use_csr
  ak_csrr a0, 0xFC0
  addi  a2, a0, 0
.endm

.macro setup_instret op, dist
  mixed \op, \dist
.endm
.macro use_instret
  ak_csrr a2, 0xC02
.endm

.macro setup_waw op, dist
  mixed \op, \dist
.endm
.macro use_waw
  addi  a0, s2, 5
  addi  a2, a0, 0
.endm

.macro setup_loop op, dist
  exact \op, 5 + \dist
.endm
.macro use_loop
  li    a2, 0
  .option push
  .option norvc
  ak_loop 0, a0, 4
  addi  a2, a2, 1
  .option pop
.endm

/* Vector setup: the product is a descriptor word or parameter word 0 of a
 * DOT job, whose result the model holds against its own run */
.macro setup_desc_w0 op, dist
  exact \op, DESC_A_W0
.endm
.macro use_desc_w0
  ak_setdesc 0, a0, s4
  ak_setdesc 1, s5, s6
  ak_setparam 0, s7
  dot_job
.endm

.macro setup_desc_w1 op, dist
  exact \op, DESC_B_W1
.endm
.macro use_desc_w1
  ak_setdesc 1, s5, a0
  ak_setdesc 0, s3, s4
  ak_setparam 0, s7
  dot_job
.endm

.macro setup_param op, dist
  exact \op, DOT_SHIFT
.endm
.macro use_param
  ak_setparam 0, a0
  ak_setdesc 0, s3, s4
  ak_setdesc 1, s5, s6
  dot_job
.endm

.macro dot_job
  ak_issue 0, 2, 0, 3
  ak_vwait s8
  ak_vres a2, 0, 1, 1
.endm

/* ============================================================================
 * Cases
 * ============================================================================ */

.macro one_case op, kind, dist
  setup_\kind \op, \dist
  li    a0, STALE
  \op   a0, t0, t1
  .rept \dist
  addi  s9, s9, 1
  .endr
  use_\kind
  add   s10, s10, a2
  addi  s11, s11, 1
.endm

.macro every_distance op, kind
  .irp dist, 0, 1, 2, 3, 4
  one_case \op, \kind, \dist
  .endr
.endm

.macro every_use op
  .irp kind, rs1, rs2, cmv, load, sdata, saddr, beq, bne, jalr, csr, instret, waw, loop, desc_w0, desc_w1, param
  every_distance \op, \kind
  .endr
.endm

  .text
  .globl main
main:
  addi  sp, sp, -16
  sw    ra, 0(sp)

  /* Scratch words: the stale value of a0 is a DTCM word of its own */
  li    s0, SCRATCH
  li    t0, 0x600DF00D
  sw    t0, LOAD_WORD - SCRATCH(s0)
  li    t0, 0x0BAD0BAD
  sw    t0, STALE - SCRATCH(s0)
  sw    zero, STORE_WORD - SCRATCH(s0)

  /* Banks 0 and 1 hold the DOT operands */
  li    t0, 0
  ak_claim t0
  li    t0, 1
  ak_claim t0
  li    t2, 0x80000
  li    t6, 0x81000
  li    t3, 0x00030001
  li    t4, 8
1:
  sw    t3, 0(t2)
  li    t5, 0x0005FFFE
  add   t3, t3, t5
  sw    t3, 0(t6)
  addi  t2, t2, 4
  addi  t6, t6, 4
  addi  t4, t4, -1
  bnez  t4, 1b

  li    s2, 0x13579BDF
  li    s3, DESC_A_W0
  li    s4, DESC_A_W1
  li    s5, DESC_B_W0
  li    s6, DESC_B_W1
  li    s7, DOT_SHIFT
  li    s8, 1
  li    s9, 0
  li    s10, 0
  li    s11, 0

  every_use mul
  every_use mulh
  every_use mulhsu
  every_use mulhu

  li    t0, CASES
  sw    s11, 0(t0)
  li    t0, SIGNATURE
  sw    s10, 0(t0)
  li    t0, FINISHED
  li    t1, 2
  sw    t1, 0(t0)
  lw    ra, 0(sp)
  addi  sp, sp, 16
  li    a0, 0
  ret

jump_target:
  li    a2, 0x77
  ret
