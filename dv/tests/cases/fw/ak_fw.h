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

#endif /* AK_FW_H */
