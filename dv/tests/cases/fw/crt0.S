/* =============================================================================
 * crt0.S : context start-up for the receive programs
 * ============================================================================= */

#include "ak_isa.h"

  .section .text.start, "ax"
  .globl _start
_start:
  /* x2 comes from CTX_SP at START; gp is not used */
  la    t0, __bss_start
  la    t1, __bss_end
1:
  bgeu  t0, t1, 2f
  sw    zero, 0(t0)
  addi  t0, t0, 4
  j     1b
2:
  call  main

  /* A wait on an empty mask never returns, so the context stays parked */
  ak_done
3:
  ak_wait x0, x0
  j     3b
