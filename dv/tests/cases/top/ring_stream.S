/* ============================================================================
 * ring_stream.S : capture ring read by blocks and released by index
 * ========================================================================== */

#include "top.h"

#define CAP0_REL        0x20918
#define CAP0_TRIGIDX    0x20920
#define CAP0_FILL       0x20924
#define BLOCK           64
#define BLOCKS          24

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(reader, idle, idle, idle, idle, idle, idle, idle)

idle:
  PARK

/* Sample n of the stream holds n in I and 5n in Q (12 bits each) */
reader:
  li    s0, MBOX
  li    s2, BANK_ADDR(2, 0)
  li    s3, 0
  li    s4, 0
  li    a0, 1 << EV_DETECT0
  WAIT(a1, a0)
  li    t0, CAP0_TRIGIDX
  lw    s1, 0(t0)

block:
  li    t0, CAP0_FILL
  lw    t0, 0(t0)
  li    t1, BLOCK
  bge   t0, t1, have
  li    a0, 1 << EV_WMARK0
  WAIT(a1, a0)
  j     block

have:
  li    t1, 0
1:
  add   t2, s1, t1
  andi  t3, t2, 1023
  slli  t3, t3, 2
  add   t3, t3, s2
  lw    t4, 0(t3)
  li    t5, 0xfff
  and   t6, t2, t5
  slli  t6, t6, 4
  slli  a2, t2, 2
  add   a2, a2, t2
  and   a2, a2, t5
  slli  a2, a2, 20
  or    t6, t6, a2
  beq   t4, t6, 2f
  addi  s4, s4, 1
  sw    s4, 4(s0)
2:
  addi  t1, t1, 1
  li    t5, BLOCK
  blt   t1, t5, 1b

  addi  s1, s1, BLOCK
  li    t0, CAP0_REL
  sw    s1, 0(t0)
  addi  s3, s3, 1
  sw    s3, 0(s0)
  li    t0, BLOCKS
  blt   s3, t0, block
  MARK(2, 1)
  PARK
