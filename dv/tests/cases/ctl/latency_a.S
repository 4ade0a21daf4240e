// =============================================================================
// latency_a.S : yields whose resume PCs are word aligned
// =============================================================================

#include "ak_test.h"

  .section .text.init
  .globl _start
_start:
  li    t0, 8
  li    a0, 0
  .balign 4
1:
  YIELD
  lui   a1, 0x12345
  addi  a0, a0, 1
  addi  t0, t0, -1
  bnez  t0, 1b
  TEST_END

  TOHOST_SECTION
