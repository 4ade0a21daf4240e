/* =============================================================================
 * slack_load.S : GRP_MIN_SLACK loaded right after done
 * ============================================================================= */

#include "ak_isa.h"

/* Group 1 registers and mailbox words */
#define MIN_SLACK    0x20438
#define GAP          0x11F40
#define LOADED       0x11F44
#define STATE        0x11F00

  .text
  .globl main
main:
  li    s2, MIN_SLACK
  li    s3, 5000
  li    s5, LOADED
  li    t1, GAP
  lw    s4, 0(t1)
  li    t0, 20

  /* arm, spin, then done with GAP instructions before the load */
  ak_rearm s3
1:
  addi  t0, t0, -1
  bnez  t0, 1b

  .option push
  .option norvc
  beqz  s4, gap0
  addi  s4, s4, -1
  beqz  s4, gap1

gap2:
  ak_done
  nop
  nop
  lw    a0, 0(s2)
  j     store

gap1:
  ak_done
  nop
  lw    a0, 0(s2)
  j     store

gap0:
  ak_done
  lw    a0, 0(s2)
  .option pop

store:
  sw    a0, 0(s5)
  li    t0, 2
  li    t1, STATE
  sw    t0, 0(t1)
  ret
