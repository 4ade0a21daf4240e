/* ============================================================================
 * top.h : task and vector instructions for the top-level programs
 * ========================================================================== */

#include "../ctl/ak_test.h"

/* Data memory layout shared with the testbench */
#define CFG             0x11000
#define MBOX            0x11800
#define MBOX_ROUND      0x3c

/* Event bits */
#define EV_DETECT0      0
#define EV_WMARK0       2
#define EV_JOB          4
#define EV_BANK         6
#define EV_SW           7

/* Task and ownership instructions; register operands by name */
#define WAIT(rd, rs)        .insn r 0x0B, 0, 1, rd, rs, x0
#define VWAIT(rs)           .insn r 0x0B, 0, 2, x0, rs, x0
#define REARM(rs)           .insn r 0x0B, 0, 5, x0, rs, x0
#define CLAIM(rs)           .insn r 0x0B, 1, 0, x0, rs, x0
#define GIVE(rs, rt)        .insn r 0x0B, 1, 1, x0, rs, rt
#define RELEASE(rs)         .insn r 0x0B, 1, 2, x0, rs, x0
#define VRES(rd, word, slot)  .insn r 0x0B, 2, (((word) << 2) | (slot)), rd, x0, x0
#define VRESC(rd, word, slot) .insn r 0x0B, 2, (0x10 | ((word) << 2) | (slot)), rd, x0, x0

/* issue: the rd field is the slot and the rs1 field the descriptor mask */
#define ISSUE(unit, op, slot, mask) .insn r 0x7B, unit, op, x##slot, x##mask, x0

#define UNIT_CMAC0      0
#define OP_FFT          1
#define OP_DOT          2
#define OP_VMUL         4

/* Entry table: context c starts at 4c */
#define ENTRY_TABLE(e0, e1, e2, e3, e4, e5, e6, e7) \
  .option push; .option norvc;                      \
  j e0; j e1; j e2; j e3; j e4; j e5; j e6; j e7;   \
  .option pop

#define PARK            \
8888: WAIT_FOREVER;     \
  j 8888b

/* Scalar address of word w of bank b */
#define BANK_ADDR(b, w) (0x80000 + 0x1000 * (b) + 4 * (w))

/* Run counter kept in data memory across abort restarts */
#define RUNS            (CFG + 0x3c)

/* Descriptor words in rs/rt from the configuration block at CFG + off */
#define LOAD_DESC(n, off)          \
  li    t3, CFG + (off);           \
  lw    t4, 0(t3);                 \
  lw    t5, 4(t3);                 \
  SETDESC(n, t4, t5)

#define LOAD_PARAM(off)            \
  li    t3, CFG + (off);           \
  lw    t4, 0(t3);                 \
  SETPARAM(0, t4)

#define STORE_MBOX(index, rs)      \
  li    t3, MBOX + 4 * (index);    \
  sw    rs, 0(t3)

#define MARK(index, value)         \
  li    t4, value;                 \
  STORE_MBOX(index, t4)
