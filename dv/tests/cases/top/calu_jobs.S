/* ============================================================================
 * calu_jobs.S : job tables run on the MAC and ALU clusters
 * ========================================================================== */

#include "top.h"

/* Word c at TABLE points to the table of context c. Word 0 of a table is the
 * mask of banks to claim, and 16-word entries follow from word 16 until a zero control
 * word. Control: bits 2:0 op - 1, 4:3 descriptor set (A, AB, AD, ABD), 6:5
 * result slot, 8:7 unit, 16 chain (issue the next entry before waiting),
 * 31:24 delay loop count. Words 1 to 6 hold descriptors 0 to 2, words 7 to 10
 * the parameters, and the program writes the slot's status word and result
 * words to words 11 to 13. */
#define TABLE           0x10000
#define ENTRY_BYTES     64
#define DONE_MBOX       48
#define CHAIN_BIT       16

  .section .text.init
  .globl _start
_start:
  ENTRY_TABLE(runner, runner, runner, runner, idle, idle, idle, idle)

idle:
  PARK

runner:
  .insn i 0x73, 2, s0, x0, -236     /* csrr s0, mhartid */
  slli  t0, s0, 2
  li    s1, TABLE
  add   t0, t0, s1
  lw    s1, 0(t0)

  /* Claim the banks of the mask */
  lw    s2, 0(s1)
  li    a0, 0
  li    t1, 16
1:
  andi  t0, s2, 1
  beqz  t0, 2f
  CLAIM(a0)
2:
  srli  s2, s2, 1
  addi  a0, a0, 1
  blt   a0, t1, 1b

  addi  s1, s1, ENTRY_BYTES
  mv    s3, s1
  la    s5, stubs

next:
  lw    s4, 0(s1)
  beqz  s4, finish
  lw    t1, 4(s1)
  lw    t2, 8(s1)
  SETDESC(0, t1, t2)
  lw    t1, 12(s1)
  lw    t2, 16(s1)
  SETDESC(1, t1, t2)
  lw    t1, 20(s1)
  lw    t2, 24(s1)
  SETDESC(2, t1, t2)
  lw    t1, 28(s1)
  SETPARAM(0, t1)
  lw    t1, 32(s1)
  SETPARAM(1, t1)
  lw    t1, 36(s1)
  SETPARAM(2, t1)
  lw    t1, 40(s1)
  SETPARAM(3, t1)

  /* Delay before the issue */
  srli  t1, s4, 24
3:
  beqz  t1, 4f
  addi  t1, t1, -1
  j     3b
4:

  /* Issue through the stub of this unit, op, descriptor set and slot */
  andi  t0, s4, 0x1ff
  slli  t0, t0, 3
  add   t0, t0, s5
  jalr  ra, 0(t0)

  srli  t0, s4, CHAIN_BIT
  andi  t0, t0, 1
  bnez  t0, chained

  /* Wait for every cluster, then collect the results of the chain */
  li    t0, 7
  VWAIT(t0)
5:
  lw    t1, 0(s3)
  srli  t1, t1, 5
  andi  t1, t1, 3
  slli  t1, t1, 4
  la    t0, readers
  add   t0, t0, t1
  jalr  ra, 0(t0)
  sw    a1, 44(s3)
  sw    a2, 48(s3)
  sw    a3, 52(s3)
  addi  s3, s3, ENTRY_BYTES
  bleu  s3, s1, 5b

chained:
  addi  s1, s1, ENTRY_BYTES
  j     next

finish:
  slli  t0, s0, 2
  li    t1, MBOX + 4 * DONE_MBOX
  add   t1, t1, t0
  li    t2, 1
  sw    t2, 0(t1)
  PARK

/* Result readers, 16 bytes each: a1 status, a2 and a3 result words */
  .option push
  .option norvc
  .balign 4
readers:
  .irp slot, 0, 1, 2, 3
  VRES(a2, 1, \slot)
  VRES(a3, 2, \slot)
  VRESC(a1, 0, \slot)
  jalr  x0, 0(ra)
  .endr

/* Issue stubs, 8 bytes each, indexed by control bits 8:0 */
  .balign 8
stubs:
  .irp unit, 0, 1, 2
  .irp slot, 0, 1, 2, 3
  .irp mask, 1, 3, 5, 7
  .irp op, 1, 2, 3, 4, 5, 6, 7, 8
  .insn r 0x7B, \unit, \op, x\slot, x\mask, x0
  jalr  x0, 0(ra)
  .endr
  .endr
  .endr
  .endr
  .option pop
