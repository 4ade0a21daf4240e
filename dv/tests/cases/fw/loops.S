/* =============================================================================
 * loops.S : yields as the last instruction of hardware loops
 * ============================================================================= */

#include "ak_isa.h"

/* Mailbox words */
#define INNER_COUNT  0x11F40
#define OUTER_COUNT  0x11F44
#define SHARED_COUNT 0x11F48
#define PEER_COUNT   0x11F4C
#define FINISHED     0x11F00

  .text
  .globl main
main:
  ak_csrr t0, 0xF14
  bnez  t0, peer

  /* ctx 0: nested loops, each ending in a yield after a post to ctx 1,
   * which ranks first, takes the controller and waits again. The post
   * comes a few instructions ahead of the yield, because a context woken
   * by a post becomes READY some cycles after the post retires. */
  li    s0, 0
  li    s1, 0
  li    s2, 0
  li    s5, 1
  li    t0, 4
  li    t1, 3
  li    a0, INNER_COUNT
  li    a1, OUTER_COUNT
  li    a2, SHARED_COUNT
  .option push
  .option norvc
outer:
  ak_loop 0, t0, 60
inner:
  ak_loop 1, t1, 28
  ak_post s5
  addi  s0, s0, 1
  sw    s0, 0(a0)
  nop
  nop
  nop
inner_last:
  ak_yield
  ak_post s5
  addi  s1, s1, 1
  sw    s1, 0(a1)
  nop
  nop
  nop
outer_last:
  ak_yield

  /* Both levels end on the same yield: level 1 is checked first */
  li    t0, 3
  li    t1, 2
shared_outer:
  ak_loop 0, t0, 32
shared_inner:
  ak_loop 1, t1, 28
  ak_post s5
  addi  s2, s2, 1
  sw    s2, 0(a2)
  nop
  nop
  nop
shared_last:
  ak_yield
  .option pop
  ak_loop_check outer, outer_last, 60
  ak_loop_check inner, inner_last, 28
  ak_loop_check shared_outer, shared_last, 32
  ak_loop_check shared_inner, shared_last, 28

  li    t0, FINISHED
  li    t1, 2
  sw    t1, 0(t0)
  li    a0, 0
  ret

/* ctx 1: counts each SW event */
peer:
  li    s0, 0
  li    s3, 1 << 7
  li    a0, PEER_COUNT
1:
  ak_wait t2, s3
  addi  s0, s0, 1
  sw    s0, 0(a0)
  j     1b
