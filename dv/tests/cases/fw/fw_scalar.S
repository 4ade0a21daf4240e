/* =============================================================================
 * fw_scalar.S : self-checking RV32IMC, loop and CSR program
 * ============================================================================= */

#include "ak_isa.h"

#define MBOX_STATE 0x11F00
#define MBOX_SIG   0x11F20

/* Each check loads its number into s11 so a failure reports it */
.macro expect reg, value, number
  li    s11, \number
  li    t6, \value
  bne   \reg, t6, fail
.endm

  .text
  .globl main
main:
  addi  sp, sp, -16
  sw    ra, 12(sp)

  /* Integer arithmetic */
  li    a0, 0x12345678
  li    a1, 0x9abcdef0
  add   a2, a0, a1
  expect a2, 0xacf13568, 1
  sub   a2, a1, a0
  expect a2, 0x88888878, 2
  xor   a2, a0, a1
  expect a2, 0x88888888, 3
  and   a2, a0, a1
  expect a2, 0x12345670, 4
  or    a2, a0, a1
  expect a2, 0x9abcdef8, 5
  srai  a2, a1, 7
  expect a2, 0xff3579bd, 6
  srli  a2, a1, 7
  expect a2, 0x013579bd, 7
  slli  a2, a0, 9
  expect a2, 0x68acf000, 8
  slt   a2, a1, a0
  expect a2, 1, 9
  sltu  a2, a1, a0
  expect a2, 0, 10

  /* Multiply and divide, corner cases included */
  mul   a2, a0, a1
  expect a2, 0x242d2080, 20
  mulhu a2, a0, a1
  expect a2, 0x0b00ea4e, 21
  mulh  a2, a0, a1
  expect a2, 0xf8cc93d6, 22
  mulhsu a2, a1, a0
  expect a2, 0xf8cc93d6, 23
  li    a3, 0x1234
  div   a2, a1, a3
  expect a2, 0xfffa6fe6, 24
  rem   a2, a1, a3
  expect a2, 0xfffff838, 25
  divu  a2, a1, a3
  expect a2, 0x00088028, 26
  remu  a2, a1, a3
  expect a2, 0x000006d0, 27
  div   a2, a1, zero
  expect a2, 0xffffffff, 28
  rem   a2, a1, zero
  expect a2, 0x9abcdef0, 29
  li    a4, 0x80000000
  li    a5, -1
  div   a2, a4, a5
  expect a2, 0x80000000, 30
  rem   a2, a4, a5
  expect a2, 0, 31

  /* Byte, half and word accesses to DTCM */
  la    a6, buffer
  sw    a1, 0(a6)
  sb    a0, 1(a6)
  lw    a2, 0(a6)
  expect a2, 0x9abc78f0, 40
  sh    a0, 2(a6)
  lw    a2, 0(a6)
  expect a2, 0x567878f0, 41
  lb    a2, 0(a6)
  expect a2, 0xfffffff0, 42
  lbu   a2, 0(a6)
  expect a2, 0x000000f0, 43
  lh    a2, 2(a6)
  expect a2, 0x00005678, 44
  lhu   a2, 0(a6)
  expect a2, 0x000078f0, 45
  lh    a2, 0(a6)
  expect a2, 0x000078f0, 46

  /* Branches and a call */
  li    a2, 0
  li    a3, 10
1:
  addi  a2, a2, 3
  addi  a3, a3, -1
  bnez  a3, 1b
  expect a2, 30, 50
  li    a0, 7
  call  triple
  expect a0, 21, 51
  li    a3, -5
  bge   a3, zero, fail
  bltu  a3, a0, fail

  /* Hardware loops: level 1 inside level 0 */
  li    a2, 0
  li    t0, 4
  li    t1, 5
  .option push
  .option norvc
outer_loop:
  ak_loop 0, t0, 16
inner_loop:
  ak_loop 1, t1, 8
  addi  a2, a2, 1
inner_end:
  addi  a2, a2, 100
outer_end:
  addi  a2, a2, 1000
  .option pop
  ak_loop_check outer_loop, outer_end, 16
  ak_loop_check inner_loop, inner_end, 8
  expect a2, 6020, 60

  /* CSRs */
  ak_csrr a2, 0xF14
  expect a2, 0, 70
  ak_csrr a2, 0xFC0
  expect a2, 1, 71
  ak_csrr a3, 0xC02
  beqz  a3, fail

  /* A yield with no other context ready continues here */
  ak_yield
  li    a2, 0x600d
  expect a2, 0x600d, 80

  li    t0, MBOX_SIG
  li    t1, 0x5ca1ab1e
  sw    t1, 0(t0)
  li    t0, MBOX_STATE
  li    t1, 2
  sw    t1, 0(t0)
  lw    ra, 12(sp)
  addi  sp, sp, 16
  ret

fail:
  li    t0, MBOX_SIG
  sw    s11, 0(t0)
  li    t0, MBOX_STATE
  li    t1, 0xE
  sw    t1, 0(t0)
  lw    ra, 12(sp)
  addi  sp, sp, 16
  ret

triple:
  slli  t0, a0, 1
  add   a0, a0, t0
  ret

  .bss
  .align 2
buffer:
  .space 16
