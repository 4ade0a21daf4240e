/* =============================================================================
 * ak_fw.h : firmware register map and testbench mailbox
 * ============================================================================= */

#ifndef AK_FW_H
#define AK_FW_H

#include <stdint.h>

#include "ak_isa.h"

#define AK_REG(addr) (*(volatile uint32_t *)(uintptr_t)(addr))

/* ============================================================================
 * Memories
 * ============================================================================ */

#define AK_DTCM_BASE        0x10000u
#define AK_BANK_BASE        0x80000u
#define AK_BANK_WORD(b, w)  AK_REG(AK_BANK_BASE + 0x1000u * (b) + 4u * (w))

/* ============================================================================
 * Capture channel registers
 * ============================================================================ */

#define AK_CAP_BASE(c)      (0x20900u + 0x40u * (c))
#define AK_CAP_CTRL(c)      AK_REG(AK_CAP_BASE(c) + 0x00u)
#define AK_CAP_CFG(c)       AK_REG(AK_CAP_BASE(c) + 0x04u)
#define AK_CAP_BANKS(c)     AK_REG(AK_CAP_BASE(c) + 0x08u)
#define AK_CAP_PRE(c)       AK_REG(AK_CAP_BASE(c) + 0x0Cu)
#define AK_CAP_WMARK(c)     AK_REG(AK_CAP_BASE(c) + 0x10u)
#define AK_CAP_TRIG(c)      AK_REG(AK_CAP_BASE(c) + 0x14u)
#define AK_CAP_REL(c)       AK_REG(AK_CAP_BASE(c) + 0x18u)
#define AK_CAP_WRIDX(c)     AK_REG(AK_CAP_BASE(c) + 0x1Cu)
#define AK_CAP_TRIGIDX(c)   AK_REG(AK_CAP_BASE(c) + 0x20u)
#define AK_CAP_FILL(c)      AK_REG(AK_CAP_BASE(c) + 0x24u)
#define AK_CAP_DROP(c)      AK_REG(AK_CAP_BASE(c) + 0x28u)
#define AK_CAP_STAT(c)      AK_REG(AK_CAP_BASE(c) + 0x2Cu)

#define AK_CAP_STATE_ARMED     2u
#define AK_CAP_STATE_TRIGGERED 4u

/* ============================================================================
 * Mailbox shared with the testbench
 * ============================================================================ */

#define AK_MBOX_STATE   AK_REG(0x11F00u)
#define AK_MBOX_TRIG    AK_REG(0x11F08u)
#define AK_MBOX_START   AK_REG(0x11F0Cu)
#define AK_MBOX_STATUS  AK_REG(0x11F10u)
#define AK_MBOX_RES0    AK_REG(0x11F14u)
#define AK_MBOX_RES1    AK_REG(0x11F18u)
#define AK_MBOX_DROP    AK_REG(0x11F1Cu)
#define AK_MBOX_SIG     AK_REG(0x11F20u)

#define AK_ST_BOOT      0u
#define AK_ST_READY     1u
#define AK_ST_DONE      2u
#define AK_ST_FAIL      0xEu

/* ============================================================================
 * Job tables of jobs.c, one region per context
 * ============================================================================ */

#define AK_JOBS_REGION(ctx)   (0x10400u + 0x500u * (ctx))

/* Word offsets in a region */
#define AK_JOBS_COUNT         0
#define AK_JOBS_BANKS         1
#define AK_JOBS_FLAGS         2
#define AK_JOBS_STATE         3
#define AK_JOBS_SUM           4
#define AK_JOBS_PASSES        5
#define AK_JOBS_WAIT          6
#define AK_JOBS_TABLE         8
#define AK_JOBS_RESULT        200
/* Parameter words 1 to 3 of the first eight jobs, three words a job, used by
 * jobs whose control word has AK_JOB_CTL_EXT set */
#define AK_JOBS_EXT           296
#define AK_JOBS_EXT_MAX       8u

#define AK_JOBS_MAX           24
#define AK_JOB_WORDS          8
#define AK_JOBS_SUM_WORDS     256u

#define AK_JOBS_FLAG_YIELD    1u
#define AK_JOBS_FLAG_SUM      2u
#define AK_JOBS_FLAG_SPIN     4u
#define AK_JOBS_FLAG_REPEAT   8u

/* Job word 7: bits 3:0 op, bits 5:4 and 7 unit (bit 7 is unit bit 2, so
 * 0x80 is the bit accelerator and 0x90 the DMA), bit 6 parameter words 1 to 3 from
 * AK_JOBS_EXT. On the MAC clusters ops 6 and 7 are undefined. On the ALU
 * cluster op 8 is DEMAP with A and D, and op 9 stands for DEMAP with
 * weights from B. */
#define AK_JOB_CTL_ISSUE_MASK 0xBFu
#define AK_JOB_CTL_EXT        0x40u
/* Bit 8: a Viterbi job that continues a chain. Its descriptor 1 base is that
 * of the job before it moved on by the A field of that job's result word 1. */
#define AK_JOB_CTL_CHAIN      0x100u

/* ============================================================================
 * Regions of sched.c, 0x100 bytes per context, and the shared pick log
 * ============================================================================ */

#define AK_SCHED_REGION(ctx)  (0x10400u + 0x100u * (ctx))
#define AK_SCHED_LOG          0x10C00u

/* Word offsets in a region */
#define AK_SCHED_COUNT        0
#define AK_SCHED_FLAGS        1
#define AK_SCHED_STATE        2
#define AK_SCHED_START        3
#define AK_SCHED_MASK         4
#define AK_SCHED_TARGET       5
#define AK_SCHED_DONE         6
#define AK_SCHED_STAMP        8

#define AK_SCHED_STAMPS       56u

#define AK_SCHED_FLAG_LOG      1u
#define AK_SCHED_FLAG_POST     2u
#define AK_SCHED_FLAG_NO_YIELD 4u

#endif /* AK_FW_H */
