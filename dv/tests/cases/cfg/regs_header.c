/* ============================================================================
 * regs_header.c : register header offsets against the register map
 * ============================================================================ */

#include "ak_regs.h"

/* Values typed from the register map document */
_Static_assert(AK_ID == 0x20000u, "ID");
_Static_assert(AK_POST == 0x2001Cu, "POST");
_Static_assert(AK_CTX_CTRL(0) == 0x20100u, "CTX_CTRL(0)");
_Static_assert(AK_CTX_JOBS(7) == 0x202ECu, "CTX_JOBS(7)");
_Static_assert(AK_BP_CTRL(3) == 0x20334u, "BP_CTRL(3)");
_Static_assert(AK_GRP_DEADLINE(0) == 0x20400u, "GRP_DEADLINE(0)");
_Static_assert(AK_GRP_CMD(31) == 0x207FCu, "GRP_CMD(31)");
_Static_assert(AK_TMR_COUNT(3) == 0x20838u, "TMR_COUNT(3)");
_Static_assert(AK_BANK_WORD(15, 1023) == 0x8FFFCu, "bank word");
_Static_assert(AK_IRQ_SWIRQ == 0x20u, "SWIRQ");
_Static_assert(AK_GRP_SCHED_VALUE(5, 7) == 0x75u, "GRP_SCHED");
_Static_assert(AK_TMR_CTRL_GROUP(12) == 0xC00u, "TMR_CTRL group");
_Static_assert(AK_EV_TIMER(3) == 0x800u, "TIMER3 event");
_Static_assert(AK_CAP_TRIGIDX(1) == 0x20960u, "CAP_TRIGIDX(1)");
_Static_assert(AK_DET_STAT(0) == 0x2093Cu, "DET_STAT(0)");
_Static_assert(AK_GAIN == 0x20980u, "GAIN");
_Static_assert(AK_AGC_LO(1) == 0x209B8u, "AGC_LO(1)");
_Static_assert(AK_CAP_TRIG_FROM(0x1234u) == 0x12340002u, "CAP_TRIG search point");
_Static_assert(AK_BANK_CTRL(15) == 0x20A7Cu, "BANK_CTRL(15)");
_Static_assert(AK_CHAN_HOME == 0x20A80u, "CHAN_HOME");

int ak_regs_header_checked(void) { return 0; }
