/* =============================================================================
 * wl_start.S : context start-up for the workload receive programs
 * ============================================================================= */

#include "ak_isa.h"

/* Both receive programs share one image, and a context restarted by an
 * abort runs this again, so nothing here clears memory that the other
 * context may be using. Every variable is written before it is read. */
  .section .text.start, "ax"
  .globl _start
_start:
  call  main

  ak_done
1:
  ak_wait x0, x0
  j     1b
