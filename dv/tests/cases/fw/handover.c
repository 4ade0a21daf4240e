/* =============================================================================
 * handover.c : circular windows across the bank edge during a hand-over
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

#define SOURCE_BANK 5u
#define ONES_FIRST  6u
#define SHARED_BANK 7u
#define OUTPUT_BANK 8u
#define ONES_SECOND 9u
#define RECEIVER    2u
#define OP_VMUL     4
#define Q14_SHIFT   14u

#define STATUS0     AK_REG(0x11F40u)
#define STATUS1     AK_REG(0x11F44u)
#define EDGE_LAST   AK_REG(0x11F48u)
#define EDGE_FIRST  AK_REG(0x11F4Cu)
#define FINISHED    AK_REG(0x11F50u)

static inline uint32_t hart_id(void)
{
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -236" : "=r"(value));
  return value;
}

/* Group 1 writes the shared bank through a circular window of 65 words
 * around the bank edge and gives it to group 2 behind that job */
static void sender(void)
{
  ak_claim(SOURCE_BANK);
  ak_claim(ONES_FIRST);
  ak_claim(SHARED_BANK);
  AK_SETDESC(0, AK_DESC_W0(100u, 0u, 200u), AK_DESC_W1(0u, 1023u, SOURCE_BANK, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(0u, 0u, 200u), AK_DESC_W1(0u, 1023u, ONES_FIRST, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(2, AK_DESC_W0(1010u, 1u, 200u),
             AK_DESC_W1(1000u, 40u, SHARED_BANK, AK_AM_CIRC, AK_DIR_WRITE));
  AK_SETPARAM(0, Q14_SHIFT);
  AK_ISSUE(AK_UNIT_CMAC0, OP_VMUL, 0, 7);
  ak_give(SHARED_BANK, RECEIVER);
  ak_post(1u);
  ak_vwait(1u << AK_UNIT_CMAC0);
  STATUS0 = AK_VRES(0, 0, 1);
  ak_release(SOURCE_BANK);
  ak_release(ONES_FIRST);
}

/* Group 2 queues its read of the same window before the hand-over is
 * served, then reads both edge words with scalar loads, which wait for it */
static void receiver(void)
{
  ak_claim(OUTPUT_BANK);
  ak_claim(ONES_SECOND);
  FINISHED = 0u;
  ak_wait(AK_EV_SW);
  AK_SETDESC(0, AK_DESC_W0(1020u, 1u, 300u),
             AK_DESC_W1(1000u, 40u, SHARED_BANK, AK_AM_CIRC, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(0u, 0u, 300u), AK_DESC_W1(0u, 1023u, ONES_SECOND, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(2, AK_DESC_W0(0u, 0u, 300u), AK_DESC_W1(0u, 1023u, OUTPUT_BANK, AK_AM_LINEAR, AK_DIR_WRITE));
  AK_SETPARAM(0, Q14_SHIFT);
  AK_ISSUE(AK_UNIT_CMAC0, OP_VMUL, 0, 7);
  EDGE_LAST = AK_BANK_WORD(SHARED_BANK, 1023u);
  EDGE_FIRST = AK_BANK_WORD(SHARED_BANK, 0u);
  ak_vwait(1u << AK_UNIT_CMAC0);
  STATUS1 = AK_VRES(0, 0, 1);
  FINISHED = 1u;
}

int main(void)
{
  if (hart_id() == 0u) sender();
  else receiver();
  return 0;
}
