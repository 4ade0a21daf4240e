/* =============================================================================
 * own_abort.S : one ownership operation after a post
 * ============================================================================= */

#include "ak_isa.h"

#define STATE        0x11F00
#define OPERATION    0x11F40
#define BANK         0x11F44
#define RECEIVER     0x11F48

#define OP_RELEASE   2

  .text
  .globl main
main:
  ak_csrr t0, 0xF14
  bnez  t0, receiver

  li    t1, OPERATION
  lw    s1, 0(t1)
  li    t1, BANK
  lw    s2, 0(t1)
  li    t1, RECEIVER
  lw    s3, 0(t1)
  li    s4, AK_EV_SW
  li    s5, STATE
  li    s6, 1

  /* give and release need the bank first */
  beqz  s1, 1f
  ak_claim s2
1:
  .option push
  .option norvc
  beq   s1, s6, give
  li    t1, OP_RELEASE
  beq   s1, t1, release

/* Straight-line nops after the wait keep the operation's EX cycle at one
 * distance from the post that wakes the context, late enough that an
 * abort written over APB can start before it. */
claim:
  sw    s6, 0(s5)
  ak_wait t2, s4
  .rept 16
  nop
  .endr
  ak_claim s2
  j     park

give:
  sw    s6, 0(s5)
  ak_wait t2, s4
  .rept 16
  nop
  .endr
  ak_give s2, s3
  j     park

release:
  sw    s6, 0(s5)
  ak_wait t2, s4
  .rept 16
  nop
  .endr
  ak_release s2

park:
  nop
  nop
  nop
  nop
  li    t1, 2
  sw    t1, 0(s5)
2:
  ak_wait t2, s4
  j     2b

/* Every other context only waits, so that events posted to its group stay
 * pending in CTX_EVENTS. */
receiver:
  li    s4, AK_EV_SW
3:
  ak_wait t2, s4
  j     3b
  .option pop
