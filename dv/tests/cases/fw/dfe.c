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

static void busy(void)
{
  for (;;) {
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
    ak_wait(AK_EV_WMARK1);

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
