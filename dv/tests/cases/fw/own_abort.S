/* =============================================================================
 * own_abort.S : one ownership operation after a post
 * ============================================================================= */

#include "ak_isa.h"

#define STATE        0x11F00
#define OPERATION    0x11F40
#define BANK         0x11F44
#define RECEIVER     0x11F48
#define QUEUED       0x11F4C
#define AHEAD        0x11F50

#define OP_RELEASE   2

/* With QUEUED set, an ALU cluster copy of the whole bank into the next bank
 * is issued first, so that the operation waits for its ticket. Straight-line
 * nops keep the operation's EX cycle at one distance from the post that
 * wakes the context, late enough that an abort written over APB can start
 * before it. */
/* Copy of bank s2 into bank s8, count 0 for 1,024 words */
.macro copy_descriptors
  li    t3, 0x3FF << 10
  slli  t4, s2, 20
  or    t4, t4, t3
  ak_setdesc 0, x0, t4
  slli  t4, s8, 20
  or    t4, t4, t3
  li    t3, 1 << 27
  or    t4, t4, t3
  ak_setdesc 2, x0, t4
  ak_setparam 0, x0
.endm

.macro after_post
  sw    s6, 0(s5)
  ak_wait t2, s4
  beqz  s7, 9f
  ak_issue AK_UNIT_CALU, 3, 0, 5
9:
  .rept 16
  nop
  .endr
.endm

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
  li    t1, QUEUED
  lw    s7, 0(t1)
  li    s4, AK_EV_SW
  li    s5, STATE
  li    s6, 1

  /* give and release need the bank first */
  beqz  s1, 1f
  ak_claim s2
1:

  beqz  s7, 2f
  addi  s8, s2, 1
  ak_claim s8
  copy_descriptors
2:
  .option push
  .option norvc
  beq   s1, s6, give
  li    t1, OP_RELEASE
  beq   s1, t1, release

claim:
  after_post
  ak_claim s2
  j     park

give:
  after_post
  ak_give s2, s3
  j     park

release:
  after_post
  ak_release s2

park:
  nop
  nop
  nop
  nop
  li    t1, 2
  sw    t1, 0(s5)
4:
  ak_wait t2, s4
  j     4b

/* Every other context waits, so that events posted to its group stay
 * pending in CTX_EVENTS. With AHEAD set it first holds the bank, and after
 * the post it copies it and releases it, so that a claim behind it waits
 * for its ticket. */
receiver:
  li    s4, AK_EV_SW
  li    t1, AHEAD
  lw    s7, 0(t1)
  beqz  s7, 3f
  li    t1, BANK
  lw    s2, 0(t1)
  addi  s8, s2, 1
  ak_claim s2
  ak_claim s8
  copy_descriptors
  ak_wait t2, s4
  ak_issue AK_UNIT_CALU, 3, 0, 5
  ak_release s2
  ak_release s8
3:
  ak_wait t2, s4
  j     3b
  .option pop
