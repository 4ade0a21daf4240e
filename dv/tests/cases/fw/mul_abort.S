/* =============================================================================
 * mul_abort.S : multiply streams of two groups under aborts
 * ============================================================================= */

#include "ak_isa.h"

#define ROUNDS       20
#define AREA0        0x10800
#define AREA1        0x10A00
#define DONE_ROUNDS  0x11F40
#define SIGNATURE    0x11F44
#define PEER_TURNS   0x11F48
#define PEER_SIG     0x11F4C
#define FINISHED     0x11F00

/* Marks the instruction right before a multiply, so that the testbench can
 * tell from the retire trace which stage the multiply was in at an abort */
#define MARKER       0x7A

/* Every multiply reads registers that were last written at least three
 * instructions before it, so no stall separates it from its marker. */
.macro chunk
  addi  zero, zero, MARKER
  mul   a0, s2, s3
  add   a1, a0, s4
  sw    a1, 0(s0)
  addi  zero, zero, MARKER
  mulh  a2, s3, s4
  xor   s5, s5, a2
  addi  zero, zero, MARKER
  mulhu a3, s4, s2
  addi  s9, s9, 1
  sub   s5, s5, a3
  addi  zero, zero, MARKER
  mulhsu a4, s2, s4
  lw    a5, 0(s0)
  add   s5, s5, a4
  add   s5, s5, a5
  add   s2, s2, a1
  xor   s3, s3, s5
  addi  s4, s4, 0x357
  addi  s9, s9, 1
  addi  s9, s9, 1
  addi  s9, s9, 1
.endm

  .text
  .globl main
main:
  ak_csrr t0, 0xF14
  bnez  t0, peer

/* ============================================================================
 * Context 0, group 1: aborted and restarted by the testbench
 * ============================================================================ */

  li    s0, AREA0
  li    s1, 0
  li    s2, 0x31415927
  li    s3, 0xB7E15163
  li    s4, 0x9E3779B9
  li    s5, 0
  li    s6, 1
  li    s7, AK_EV_SW
  li    s9, 0

  /* The peer may be waiting for a token that an abort took */
  ak_post s6
  .option push
  .option norvc
round:
  chunk
  chunk
  chunk
  chunk
  .option pop
  addi  s1, s1, 1
  ak_post s6
  ak_wait t2, s7
  li    t0, ROUNDS
  bltu  s1, t0, round

  li    t0, DONE_ROUNDS
  sw    s1, 0(t0)
  li    t0, SIGNATURE
  sw    s5, 0(t0)
  li    t0, FINISHED
  li    t1, 2
  sw    t1, 0(t0)
  li    a0, 0
  ret

/* ============================================================================
 * Context 1, group 2: the other stream, never aborted
 * ============================================================================ */

peer:
  li    s0, AREA1
  li    s2, 0x27182818
  li    s3, 0x6A09E667
  li    s4, 0xBB67AE85
  li    s5, 0
  li    s6, 0
  li    s7, AK_EV_SW
  li    s8, 0
  li    s10, PEER_TURNS
  li    s11, PEER_SIG
1:
  ak_wait t2, s7
  .option push
  .option norvc
  chunk
  .option pop
  addi  s8, s8, 1
  sw    s8, 0(s10)
  sw    s5, 0(s11)
  ak_post s6
  j     1b
