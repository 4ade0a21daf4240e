/* =============================================================================
 * ring_abort.S : ring release placed against an abort
 * ============================================================================= */

#include "ak_isa.h"

#define RING         2
#define CAP_TRIG     0x20914
#define STATE        0x11F00
#define ST_READY     1

  .text
  .globl main
main:
  ak_csrr t0, 0xF14
  bnez  t0, park

  /* Context 0, group 1, the packet group of channel 0 */
  li    s0, RING
  li    s1, AK_EV_SW
  ak_wait t1, s1
  li    t0, CAP_TRIG
  li    t1, 1
  sw    t1, 0(t0)
  li    s1, AK_EV_DETECT0
  ak_wait t1, s1
  li    t0, STATE
  li    t1, ST_READY
  sw    t1, 0(t0)

  /* A second POST, against which the testbench places the abort. The
   * no-ops let a gap of zero put t0 ahead of the release's EX cycle. */
  li    s1, AK_EV_SW
  ak_wait t1, s1
  nop
  nop
  nop
  nop
  ak_release s0
spin:
  j     spin

park:
  ak_wait x0, x0
  j     park
