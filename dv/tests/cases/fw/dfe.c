/* =============================================================================
 * dfe.c : packet task on capture channel 1, and a busy task of another group
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

#define CHANNEL     1u
#define RING_BANK   4u
#define RING_WORDS  1024u
#define SCAN_WORDS  300u
#define MARKER      0x80007FF0u

/* Counters live in the mailbox, because an abort restarts the program */
#define ACCEPTS     AK_REG(0x11F40u)
#define REJECTS     AK_REG(0x11F44u)
#define TRIGS(n)    AK_REG(0x11F48u + 4u * (n))
#define BUSY_COUNT  AK_REG(0x11F80u)
#define HOLD_AFTER  AK_REG(0x11F84u)
#define NARROWBAND  AK_REG(0x11F88u)
#define EARLY_REL   AK_REG(0x11F8Cu)

static inline uint32_t hart_id(void)
{
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -236" : "=r"(value));
  return value;
}

/* csrr of group (0xFC0) */
static inline uint32_t group_id(void)
{
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -64" : "=r"(value));
  return value;
}

/* The other group either yields in a loop or, with NARROWBAND set, runs
 * its longest task over and over: a correlation of 1,008 lags */
static void busy(void)
{
  if (NARROWBAND) {
    ak_claim(8u);
    ak_claim(9u);
    ak_claim(10u);
  }
  for (;;) {
    if (NARROWBAND) {
      AK_SETDESC(0, AK_DESC_W0(0u, 0u, 16u), AK_DESC_W1(0u, 1023u, 8u, AK_AM_LINEAR, AK_DIR_READ));
      AK_SETDESC(1, AK_DESC_W0(0u, 0u, 16u), AK_DESC_W1(0u, 1023u, 9u, AK_AM_LINEAR, AK_DIR_READ));
      AK_SETDESC(2, AK_DESC_W0(0u, 0u, 1008u), AK_DESC_W1(0u, 1023u, 10u, AK_AM_LINEAR, AK_DIR_WRITE));
      AK_SETPARAM(0, 8u);
      AK_ISSUE(AK_UNIT_CMAC0, 3, 0, 7);
      ak_vwait(1u << AK_UNIT_CMAC0);
      (void)AK_VRES(0, 0, 1);
    }
    BUSY_COUNT = BUSY_COUNT + 1u;
    ak_yield();
  }
}

/* A packet carries MARKER within SCAN_WORDS of its trigger. A detect
 * without it is a false one, and the task aborts its own group, which
 * returns the ring and restarts the task. */
int main(void)
{
  if (hart_id() != 0u) busy();

  for (;;) {
    ak_wait(AK_EV_DETECT1);
    uint32_t trig = AK_CAP_TRIGIDX(CHANNEL);
    TRIGS((ACCEPTS + REJECTS) & 7u) = trig;
    /* A ring that arrives nearly full of history is released up to the
     * trigger at once, so the packet itself has room */
    if (EARLY_REL) {
      AK_CAP_REL(CHANNEL) = trig;
      while (AK_CAP_FILL(CHANNEL) < SCAN_WORDS) ak_yield();
    } else {
      ak_wait(AK_EV_WMARK1);
    }

    uint32_t found = 0u;
    for (uint32_t n = 0u; n < SCAN_WORDS && !found; n++) {
      found = AK_BANK_WORD(RING_BANK, (trig + n) % RING_WORDS) == MARKER;
    }
    if (!found) {
      REJECTS = REJECTS + 1u;
      ak_abort(group_id());
    }

    ACCEPTS = ACCEPTS + 1u;
    if (ACCEPTS >= HOLD_AFTER) ak_wait(0u);
    ak_release(RING_BANK);
  }
  return 0;
}
