/* ============================================================================
 * ak_regs.h : Angklung-BBP register offsets and fields
 * ============================================================================ */

#ifndef AK_REGS_H
#define AK_REGS_H

/* ----------------------------------------------------------------------------
 * Address map
 * ------------------------------------------------------------------------- */

#define AK_ITCM_BASE            0x00000u
#define AK_DTCM_BASE            0x10000u
#define AK_REG_BASE             0x20000u
#define AK_BANK_BASE            0x80000u
#define AK_BANK_STRIDE          0x1000u
#define AK_BANK_WORD(b, w)      (AK_BANK_BASE + AK_BANK_STRIDE * (b) + 4u * (w))

/* ----------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */

#define AK_ID                   (AK_REG_BASE + 0x000u)
#define AK_CTRL                 (AK_REG_BASE + 0x004u)
#define AK_STATUS               (AK_REG_BASE + 0x008u)
#define AK_TIME                 (AK_REG_BASE + 0x00Cu)
#define AK_IRQ_STATUS           (AK_REG_BASE + 0x010u)
#define AK_IRQ_ENABLE           (AK_REG_BASE + 0x014u)
#define AK_IRQ_SET              (AK_REG_BASE + 0x018u)
#define AK_POST                 (AK_REG_BASE + 0x01Cu)

#define AK_ID_VALUE             0x414B0100u

#define AK_CTRL_DMA_STOP        (1u << 0)

#define AK_STATUS_IDLE          (1u << 0)
#define AK_STATUS_DMA_IDLE      (1u << 1)
#define AK_STATUS_SCHED_IDLE    (1u << 2)

#define AK_IRQ_ABORT            (1u << 0)
#define AK_IRQ_MISS             (1u << 1)
#define AK_IRQ_FAULT            (1u << 2)
#define AK_IRQ_DEBUG            (1u << 3)
#define AK_IRQ_OVERFLOW         (1u << 4)
#define AK_IRQ_SWIRQ            (1u << 5)

/* ----------------------------------------------------------------------------
 * Context registers, context n = 0..7
 * ------------------------------------------------------------------------- */

#define AK_CTX_BASE(n)          (AK_REG_BASE + 0x100u + 0x40u * (n))
#define AK_CTX_CTRL(n)          (AK_CTX_BASE(n) + 0x00u)
#define AK_CTX_STATUS(n)        (AK_CTX_BASE(n) + 0x04u)
#define AK_CTX_PC(n)            (AK_CTX_BASE(n) + 0x08u)
#define AK_CTX_SP(n)            (AK_CTX_BASE(n) + 0x0Cu)
#define AK_CTX_GROUP(n)         (AK_CTX_BASE(n) + 0x10u)
#define AK_CTX_WAKE(n)          (AK_CTX_BASE(n) + 0x14u)
#define AK_CTX_CYCLES(n)        (AK_CTX_BASE(n) + 0x18u)
#define AK_CTX_EVENTS(n)        (AK_CTX_BASE(n) + 0x1Cu)
#define AK_CTX_FAULT_CAUSE(n)   (AK_CTX_BASE(n) + 0x20u)
#define AK_CTX_FAULT_PC(n)      (AK_CTX_BASE(n) + 0x24u)
#define AK_CTX_FAULT_VALUE(n)   (AK_CTX_BASE(n) + 0x28u)
#define AK_CTX_JOBS(n)          (AK_CTX_BASE(n) + 0x2Cu)

#define AK_CTX_CTRL_START       (1u << 0)
#define AK_CTX_CTRL_HALT        (1u << 1)
#define AK_CTX_CTRL_RESUME      (1u << 2)
#define AK_CTX_CTRL_STEP        (1u << 3)

#define AK_CTX_STATUS_STATE(v)  ((v) & 0x7u)
#define AK_CTX_STATUS_HALT_PENDING (1u << 4)
#define AK_CTX_STATUS_STEP      (1u << 5)
#define AK_CTX_STATUS_PARKED    (1u << 6)
#define AK_CTX_STATUS_ON_UNITS  (1u << 7)
#define AK_CTX_STATUS_BUSY(v)   (((v) >> 8) & 0x3Fu)

#define AK_CTX_IDLE             0u
#define AK_CTX_READY            1u
#define AK_CTX_RUNNING          2u
#define AK_CTX_WAITING          3u
#define AK_CTX_HALTED           4u

#define AK_CTX_EVENTS_PENDING(v)   ((v) & 0xFFFFu)
#define AK_CTX_EVENTS_WAIT_MASK(v) (((v) >> 16) & 0xFFFFu)
#define AK_CTX_JOBS_UNIT(v, u)  (((v) >> (4u * (u))) & 0xFu)

/* ----------------------------------------------------------------------------
 * Events, units and fault causes
 * ------------------------------------------------------------------------- */

#define AK_EV_DETECT0           (1u << 0)
#define AK_EV_DETECT1           (1u << 1)
#define AK_EV_WMARK0            (1u << 2)
#define AK_EV_WMARK1            (1u << 3)
#define AK_EV_JOB               (1u << 4)
#define AK_EV_DMA               (1u << 5)
#define AK_EV_BANK              (1u << 6)
#define AK_EV_SW                (1u << 7)
#define AK_EV_TIMER(k)          (1u << (8u + (k)))
#define AK_EV_RETRY             (1u << 15)

#define AK_UNIT_CMAC0           0u
#define AK_UNIT_CMAC1           1u
#define AK_UNIT_CALU            2u
#define AK_UNIT_VIT             3u
#define AK_UNIT_BIT             4u
#define AK_UNIT_DMA             5u

#define AK_FAULT_NONE           0u
#define AK_FAULT_ILLEGAL        1u
#define AK_FAULT_MISALIGN       2u
#define AK_FAULT_ACCESS         3u
#define AK_FAULT_BANK_OWNER     4u
#define AK_FAULT_BANK_TWICE     5u
#define AK_FAULT_SCALAR         6u
#define AK_FAULT_EBREAK         7u

/* ----------------------------------------------------------------------------
 * Breakpoint registers, breakpoint k = 0..3
 * ------------------------------------------------------------------------- */

#define AK_BP_PC(k)             (AK_REG_BASE + 0x300u + 0x10u * (k))
#define AK_BP_CTRL(k)           (AK_REG_BASE + 0x304u + 0x10u * (k))

#define AK_BP_CTRL_ENABLE       (1u << 0)
#define AK_BP_CTRL_CTX_MATCH    (1u << 1)
#define AK_BP_CTRL_CTX(c)       (((c) & 0x7u) << 4)

/* ----------------------------------------------------------------------------
 * Task-group registers, group g = 0..31
 * ------------------------------------------------------------------------- */

#define AK_GRP_BASE(g)          (AK_REG_BASE + 0x400u + 0x20u * (g))
#define AK_GRP_DEADLINE(g)      (AK_GRP_BASE(g) + 0x00u)
#define AK_GRP_SCHED(g)         (AK_GRP_BASE(g) + 0x04u)
#define AK_GRP_ABS(g)           (AK_GRP_BASE(g) + 0x08u)
#define AK_GRP_STATUS(g)        (AK_GRP_BASE(g) + 0x0Cu)
#define AK_GRP_MISSES(g)        (AK_GRP_BASE(g) + 0x10u)
#define AK_GRP_ABORTS(g)        (AK_GRP_BASE(g) + 0x14u)
#define AK_GRP_MIN_SLACK(g)     (AK_GRP_BASE(g) + 0x18u)
#define AK_GRP_CMD(g)           (AK_GRP_BASE(g) + 0x1Cu)

#define AK_GRP_SCHED_VALUE(cls, prio) (((cls) & 0x7u) | (((prio) & 0x7u) << 4))

#define AK_GRP_STATUS_ARMED     (1u << 0)
#define AK_GRP_STATUS_ABORTING  (1u << 1)
#define AK_GRP_STATUS_EPOCH(v)  (((v) >> 8) & 0xFu)
#define AK_GRP_STATUS_CAUSE(v)  (((v) >> 16) & 0x7u)

#define AK_GRP_CMD_ARM          (1u << 0)
#define AK_GRP_CMD_DISARM       (1u << 1)
#define AK_GRP_CMD_ABORT        (1u << 2)

#define AK_CAUSE_SW             0u
#define AK_CAUSE_MISS           1u
#define AK_CAUSE_BOUNDS         2u
#define AK_CAUSE_DMA            3u
#define AK_CAUSE_FAULT          4u

/* ----------------------------------------------------------------------------
 * Timer registers, timer k = 0..3
 * ------------------------------------------------------------------------- */

#define AK_TMR_CTRL(k)          (AK_REG_BASE + 0x800u + 0x10u * (k))
#define AK_TMR_PERIOD(k)        (AK_REG_BASE + 0x804u + 0x10u * (k))
#define AK_TMR_COUNT(k)         (AK_REG_BASE + 0x808u + 0x10u * (k))

#define AK_TMR_CTRL_ENABLE      (1u << 0)
#define AK_TMR_CTRL_PERIODIC    (1u << 1)
#define AK_TMR_CTRL_GROUP(g)    (((g) & 0x1Fu) << 8)

/* ----------------------------------------------------------------------------
 * ALU cluster jobs: op codes, parameter word fields, LLR bytes
 * ------------------------------------------------------------------------- */

#define AK_CALU_OP_ADD          0x01u
#define AK_CALU_OP_SUB          0x02u
#define AK_CALU_OP_COPY         0x03u
#define AK_CALU_OP_MAG2         0x04u
#define AK_CALU_OP_MAX          0x05u
#define AK_CALU_OP_ROT          0x06u
#define AK_CALU_OP_CORDIC       0x07u
#define AK_CALU_OP_DEMAP        0x08u

#define AK_CALU_P0_MOD(m)       ((m) & 0x7u)
#define AK_CALU_P0_WEIGHT       (1u << 3)
#define AK_CALU_P0_KEY_REAL     (1u << 0)
#define AK_CALU_P0_SHIFT(k)     (((k) & 0x1Fu) << 8)
#define AK_CALU_P1_DEMAP(d, g)  (((d) & 0xFFFFu) | (((g) & 0xFFFFu) << 16))

#define AK_CALU_MOD_BPSK        0u
#define AK_CALU_MOD_QPSK        1u
#define AK_CALU_MOD_QAM16       2u
#define AK_CALU_MOD_QAM64       3u
#define AK_CALU_MOD_QAM256      4u

/* LLR n of a DEMAP output is byte n % 4 of word n / 4, sign-extended 6 bits */
#define AK_CALU_LLR(word, n)    ((int)(signed char)(((word) >> (8u * ((n) & 3u))) & 0xFFu))
#define AK_CALU_LLR_MAX         31

/* ----------------------------------------------------------------------------
 * Viterbi decoder jobs (doc/units/ak_vit.rst)
 * ------------------------------------------------------------------------- */

#define AK_VIT_OP_DECODE        0x01u

/* Parameter word 0 */
#define AK_VIT_P0_G0(g)         ((g) & 0x7Fu)
#define AK_VIT_P0_G1(g)         (((g) & 0x7Fu) << 8)
#define AK_VIT_P0_FIRST         (1u << 16)
#define AK_VIT_P0_LAST          (1u << 17)
#define AK_VIT_P0_CONT          (1u << 18)
#define AK_VIT_P0_TRUNC         (1u << 19)
#define AK_VIT_P0_EQUAL         (1u << 20)

/* Parameter word 1 */
#define AK_VIT_P1_LEN(n)        ((n) & 0xFFFu)
#define AK_VIT_P1_STATE_OFF(w)  (((w) & 0x3FFu) << 16)

/* Parameter word 2: pattern of period p, keep masks of c0 and c1 */
#define AK_VIT_P2_PATTERN(p, keep0, keep1) \
  (((keep0) & 0xFFu) | (((keep1) & 0xFFu) << 8) | ((((p) - 1u) & 0x7u) << 16))
#define AK_VIT_RATE_1_2         AK_VIT_P2_PATTERN(1u, 0x01u, 0x01u)
#define AK_VIT_RATE_2_3         AK_VIT_P2_PATTERN(2u, 0x03u, 0x01u)
#define AK_VIT_RATE_3_4         AK_VIT_P2_PATTERN(3u, 0x03u, 0x05u)
#define AK_VIT_RATE_5_6         AK_VIT_P2_PATTERN(5u, 0x0Bu, 0x15u)

/* State area of a chained block, in words of the output bank */
#define AK_VIT_STATE_WORDS      236u
#define AK_VIT_STATE_MARKER     0x7E11u

/* Result words */
#define AK_VIT_RES1_END_STATE(v) ((v) & 0x3Fu)
#define AK_VIT_RES1_STEPS(v)     (((v) >> 16) & 0xFFFFu)

/* ----------------------------------------------------------------------------
 * DMA jobs (unit 5): descriptor slot 0 names the bank, parameter 0 the
 * system memory byte address, a multiple of 16
 * ------------------------------------------------------------------------- */

#define AK_DMA_OP_MOVE          0x00u
#define AK_DMA_ADDR_ALIGN       16u
#define AK_DMA_MAX_WORDS        1024u
#define AK_DMA_DIR_TO_BANK      1u
#define AK_DMA_DIR_FROM_BANK    0u

/* Completion status in bits 6:4 of a result slot's status word */
#define AK_CST_DONE             0u
#define AK_CST_ABORTED          1u
#define AK_CST_BOUNDS           2u
#define AK_CST_SATURATED        3u
#define AK_CST_ERROR            4u

/* ----------------------------------------------------------------------------
 * Ranges owned by other units
 * ------------------------------------------------------------------------- */

#define AK_CAP_REG_BASE         (AK_REG_BASE + 0x900u)
#define AK_BANK_REG_BASE        (AK_REG_BASE + 0xA00u)
#define AK_DMA_REG_BASE         (AK_REG_BASE + 0xB00u)

/* ----------------------------------------------------------------------------
 * Capture channels, channel c = 0..1 (doc/units/ak_dfe.rst)
 * ------------------------------------------------------------------------- */

#define AK_CAP_BASE(c)          (AK_CAP_REG_BASE + 0x40u * (c))
#define AK_CAP_CTRL(c)          (AK_CAP_BASE(c) + 0x00u)
#define AK_CAP_CFG(c)           (AK_CAP_BASE(c) + 0x04u)
#define AK_CAP_BANKS(c)         (AK_CAP_BASE(c) + 0x08u)
#define AK_CAP_PRE(c)           (AK_CAP_BASE(c) + 0x0Cu)
#define AK_CAP_WMARK(c)         (AK_CAP_BASE(c) + 0x10u)
#define AK_CAP_TRIG(c)          (AK_CAP_BASE(c) + 0x14u)
#define AK_CAP_REL(c)           (AK_CAP_BASE(c) + 0x18u)
#define AK_CAP_WRIDX(c)         (AK_CAP_BASE(c) + 0x1Cu)
#define AK_CAP_TRIGIDX(c)       (AK_CAP_BASE(c) + 0x20u)
#define AK_CAP_FILL(c)          (AK_CAP_BASE(c) + 0x24u)
#define AK_CAP_DROP(c)          (AK_CAP_BASE(c) + 0x28u)
#define AK_CAP_STAT(c)          (AK_CAP_BASE(c) + 0x2Cu)
#define AK_DET_CFG(c)           (AK_CAP_BASE(c) + 0x30u)
#define AK_DET_THR(c)           (AK_CAP_BASE(c) + 0x34u)
#define AK_DET_NF(c)            (AK_CAP_BASE(c) + 0x38u)
#define AK_DET_STAT(c)          (AK_CAP_BASE(c) + 0x3Cu)
#define AK_GAIN                 (AK_CAP_REG_BASE + 0x80u)
#define AK_AGC_CFG(c)           (AK_CAP_REG_BASE + 0xA0u + 0x10u * (c))
#define AK_AGC_HI(c)            (AK_CAP_REG_BASE + 0xA4u + 0x10u * (c))
#define AK_AGC_LO(c)            (AK_CAP_REG_BASE + 0xA8u + 0x10u * (c))

#define AK_CAP_CTRL_ENABLE      (1u << 0)
#define AK_CAP_CFG_PORTS(m)     ((m) & 0x1Fu)
#define AK_CAP_CFG_GROUP(g)     (((g) & 0x1Fu) << 8)
#define AK_CAP_BANK(p, b)       (((b) & 0xFu) << (4u * (p)))
#define AK_CAP_TRIG_SOFT        (1u << 0)
#define AK_CAP_TRIG_FROM(i)     ((1u << 1) | (((i) & 0xFFFFu) << 16))

#define AK_CAP_STAT_STATE(v)    ((v) & 0x7u)
#define AK_CAP_STAT_HELD        (1u << 4)
#define AK_CAP_STAT_ABORT_WAIT  (1u << 5)
#define AK_CAP_STAT_FROM        (1u << 6)
#define AK_CAP_STAT_OVF         (1u << 8)
#define AK_CAP_STAT_RELERR      (1u << 9)
#define AK_CAP_STAT_SKEW        (1u << 10)

#define AK_DET_CFG_PORT(p)      ((p) & 0x7u)
#define AK_DET_CFG_EN           (1u << 4)
#define AK_DET_CFG_DELAY(d)     (((d) & 0x1Fu) << 8)
#define AK_DET_CFG_WINDOW(w)    (((w) & 0x1Fu) << 16)
#define AK_DET_CFG_NF_SHIFT(s)  (((s) & 0xFu) << 24)
#define AK_DET_THR_VALUE(hi, lo, gate, dwell) \
  (((hi) & 0xFFu) | (((lo) & 0xFFu) << 8) | (((gate) & 0xFFu) << 16) | (((dwell) & 0xFFu) << 24))
#define AK_DET_STAT_STATE(v)    ((v) & 0x3u)
#define AK_DET_STAT_COUNT(v)    (((v) >> 8) & 0xFFu)
#define AK_DET_STAT_FIRES(v)    (((v) >> 16) & 0xFFFFu)

#define AK_AGC_CFG_VALUE(en, map, step, settle) \
  (((en) & 0x1u) | (((map) & 0xFu) << 4) | (((step) & 0x3Fu) << 8) | (((settle) & 0xFFFFu) << 16))

/* ----------------------------------------------------------------------------
 * Bank registers, bank b = 0..15 (doc/units/ak_mem.rst)
 * ------------------------------------------------------------------------- */

#define AK_BANK_STAT(b)         (AK_BANK_REG_BASE + 0x8u * (b))
#define AK_BANK_CTRL(b)         (AK_BANK_REG_BASE + 0x4u + 0x8u * (b))
#define AK_CHAN_HOME            (AK_BANK_REG_BASE + 0x80u)

#define AK_BANK_KIND_FREE       0u
#define AK_BANK_KIND_GROUP      1u
#define AK_BANK_KIND_CHAN       2u

#define AK_BANK_OWNER_ID(v)     ((v) & 0x1Fu)
#define AK_BANK_OWNER_KIND(v)   (((v) >> 5) & 0x3u)
#define AK_BANK_FINAL_ID(v)     (((v) >> 8) & 0x1Fu)
#define AK_BANK_FINAL_KIND(v)   (((v) >> 13) & 0x3u)
#define AK_BANK_HOME_ID(v)      (((v) >> 16) & 0x1Fu)
#define AK_BANK_HOME_KIND(v)    (((v) >> 21) & 0x3u)
#define AK_BANK_TICKET_NEXT(v)  (((v) >> 24) & 0x7u)
#define AK_BANK_TICKET_SERVE(v) (((v) >> 28) & 0x7u)
#define AK_BANK_CTRL_BIND(c)    ((1u << 8) | ((c) & 0x1u))
#define AK_BANK_CTRL_UNBIND     0u

/* ----------------------------------------------------------------------------
 * Bit accelerator jobs (doc/units/ak_bit.rst)
 * ------------------------------------------------------------------------- */

#define AK_BIT_OP_DEINT_RC      0x01u
#define AK_BIT_OP_DEINT_TAB     0x02u
#define AK_BIT_OP_DESCRAMBLE    0x03u
#define AK_BIT_OP_CRC           0x04u
#define AK_BIT_OP_PACK          0x05u
#define AK_BIT_OP_UNPACK        0x06u

#define AK_BIT_RC_PARAM(rows, cols, esize_log) \
  (((rows) & 0x7FFu) | (((cols) & 0x7FFu) << 11) | (((esize_log) & 0x3u) << 22))
#define AK_BIT_SCRAMBLE_PARAM(bits, recover) \
  (((bits) & 0xFFFFu) | (((recover) & 0x1u) << 16))
#define AK_BIT_CRC_PARAM(bits, width, refin, refout) \
  (((bits) & 0xFFFFu) | (((width) & 0x3Fu) << 16) | (((refin) & 0x1u) << 22) | \
   (((refout) & 0x1u) << 23))
#define AK_BIT_PACK_PARAM(count, select) \
  (((count) & 0xFFFFu) | (((select) & 0x7u) << 16))
#define AK_BIT_UNPACK_PARAM(bits, magnitude) \
  (((bits) & 0xFFFFu) | (((magnitude) & 0x1Fu) << 16))

/* Result word 0 of a refused job (status 4), one bit per failed check */
#define AK_BIT_CHK_OP           (1u << 0)
#define AK_BIT_CHK_DESC         (1u << 1)
#define AK_BIT_CHK_DIR          (1u << 2)
#define AK_BIT_CHK_COUNT        (1u << 3)
#define AK_BIT_CHK_PARAM        (1u << 4)

/* Result word 1 of a CRC job */
#define AK_BIT_CRC_MATCH        (1u << 0)

#endif /* AK_REGS_H */
