/* =============================================================================
 * detect.c : packet task that checks each detect by its energy
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

#define RING_WORDS  1024u

/* Settings from the test, counts back to it, all in the mailbox, because an
 * abort restarts the program */
#define ACCEPTS     AK_REG(0x11F40u)
#define REJECTS     AK_REG(0x11F44u)
#define TRIGS(n)    AK_REG(0x11F48u + 4u * (n))
#define BUSY_COUNT  AK_REG(0x11F80u)
#define HOLD_AFTER  AK_REG(0x11F84u)
#define NARROWBAND  AK_REG(0x11F88u)
#define EARLY_REL   AK_REG(0x11F8Cu)
#define CHANNEL     AK_REG(0x11F90u)
#define BANK_MASK   AK_REG(0x11F94u)
#define CHECK_BANK  AK_REG(0x11F98u)
#define CHECK_FROM  AK_REG(0x11F9Cu)
#define CHECK_WORDS AK_REG(0x11FA0u)
#define ENERGY_MIN  AK_REG(0x11FA4u)
#define ENERGIES(n) AK_REG(0x11FA8u + 4u * (n))
#define DROPS(n)    AK_REG(0x11FC8u + 4u * (n))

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

/* Sum of I^2 + Q^2 of the 12-bit samples of a ring span */
static uint32_t energy(uint32_t bank, uint32_t first, uint32_t words)
{
  uint32_t sum = 0u;
  for (uint32_t n = 0u; n < words; n++) {
    uint32_t word = AK_BANK_WORD(bank, (first + n) % RING_WORDS);
    int32_t i_value = ((int32_t)(word << 16)) >> 20;
    int32_t q_value = ((int32_t)word) >> 20;
    sum += (uint32_t)(i_value * i_value + q_value * q_value);
  }
  return sum;
}

/* A detect whose span CHECK_FROM samples past the trigger holds less energy
 * than ENERGY_MIN is a false one: the task aborts its own group, which
 * returns the ring and restarts the task. A trigger held meanwhile is posted
 * once the abort has ended. */
int main(void)
{
  if (hart_id() != 0u) busy();

  uint32_t channel = CHANNEL;
  uint32_t detect = channel ? AK_EV_DETECT1 : AK_EV_DETECT0;

  for (;;) {
    ak_wait(detect);
    uint32_t trig = AK_CAP_TRIGIDX(channel);
    uint32_t seen = (ACCEPTS + REJECTS) & 7u;
    TRIGS(seen) = trig;
    /* A ring that arrives nearly full of history is released up to the
     * trigger at once, so the packet itself has room */
    if (EARLY_REL) AK_CAP_REL(channel) = trig;
    uint32_t need = CHECK_FROM + CHECK_WORDS;
    while (((AK_CAP_WRIDX(channel) - trig) & 0xFFFFu) < need) ak_yield();

    uint32_t sum = energy(CHECK_BANK, trig + CHECK_FROM, CHECK_WORDS);
    ENERGIES(seen) = sum;
    /* The ring has room again here, so no drop is in flight */
    DROPS(seen) = AK_CAP_DROP(channel);
    if (sum < ENERGY_MIN) {
      REJECTS = REJECTS + 1u;
      ak_abort(group_id());
    }

    ACCEPTS = ACCEPTS + 1u;
    if (ACCEPTS >= HOLD_AFTER) ak_wait(0u);
    for (uint32_t bank = 0u; bank < 16u; bank++) {
      if (BANK_MASK & (1u << bank)) ak_release(bank);
    }
  }
  return 0;
}
