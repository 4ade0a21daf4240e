/* =============================================================================
 * ctx_leave.S : two contexts leaving the controller in turn
 * ============================================================================= */

#include "ak_isa.h"

  .text
  .globl main
main:
  ak_csrr t0, 0xF14
  bnez  t0, yielder

/* ctx 0: takes each SW event and waits again. It ranks first, so every
 * yield of ctx 1 hands it the controller, and its second wait of a turn
 * finds nothing pending and leaves. */
waiter:
  li    s0, 0
  li    s3, AK_EV_SW
  .option push
  .option norvc
1:
  ak_wait t2, s3
  addi  s0, s0, 1
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  j     1b
  .option pop

/* ctx 1: posts ctx 0 late in its turn and yields to it. The nops after the
 * post cover the cycles a post takes to make its target READY. */
yielder:
  li    s1, 0
  li    s5, 0
  .option push
  .option norvc
2:
  addi  s1, s1, 1
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  ak_post s5
  nop
  nop
  nop
  nop
  nop
  ak_yield
  j     2b
  .option pop
