/* ============================================================================
 * ak_test.h : controller test macros, custom instructions and end marker
 * ========================================================================== */

/* The reference build (-DSPIKE) turns task instructions into 4-byte no-ops so
 * that addresses match, and hardware loops into counted branches. */

#define NOP4            .insn i 0x13, 0, x0, x0, 0

#ifdef SPIKE
#define YIELD           NOP4
#define POST(rs)        NOP4
#define DONE            NOP4
#define SETPARAM(n, rs) NOP4
#define SETDESC(n, a, b) NOP4
#define WAIT_FOREVER    NOP4
#define ABORT(rs)       NOP4
#else
#define YIELD           .insn r 0x0B, 0, 0, x0, x0, x0
#define POST(rs)        .insn r 0x0B, 0, 3, x0, rs, x0
#define DONE            .insn r 0x0B, 0, 4, x0, x0, x0
#define SETPARAM(n, rs) .insn r 0x2B, 1, n, x0, rs, x0
#define SETDESC(n, a, b) .insn r 0x2B, 0, n, x0, a, b
#define WAIT_FOREVER    .insn r 0x0B, 0, 1, x0, x0, x0
#define ABORT(rs)       .insn r 0x0B, 0, 6, x0, rs, x0
#endif

/* Hardware loop: LOOP_BEGIN(level, count register, label of the last body
 * instruction, label of the body start) ... LOOP_END(level, body start). The
 * reference counts in s10 (level 1) and s11 (level 0). The count register is
 * given by number. */
#ifdef SPIKE
#define LOOP_BEGIN(lvl, rs, last, first) mv LOOP_REG_##lvl, x##rs; first:
#define LOOP_END(lvl, first) addi LOOP_REG_##lvl, LOOP_REG_##lvl, -1; bgtz LOOP_REG_##lvl, first
#else
#define LOOP_BEGIN(lvl, rs, last, first) 8888: .4byte ((((last) - 8888b) & 0xfff) << 20) | ((rs) << 15) | ((lvl) << 12) | 0x5B; first:
#define LOOP_END(lvl, first)
#endif
#define LOOP_REG_0 s11
#define LOOP_REG_1 s10

/* End of a test context: mark tohost, then wait for nothing */
#define TEST_END        \
  la t6, tohost;        \
  li t5, 1;             \
  sw t5, 0(t6);         \
  WAIT_FOREVER;         \
9999: j 9999b

#define TOHOST_SECTION               \
  .section .tohost, "aw";            \
  .align 3;                          \
  .globl tohost;                     \
tohost: .dword 0;                    \
  .globl fromhost;                   \
fromhost: .dword 0
