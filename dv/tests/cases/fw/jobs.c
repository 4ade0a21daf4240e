/* =============================================================================
 * jobs.c : run a job table written by the testbench
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

/* Context n has its table region at AK_JOBS_REGION(n), laid out as in
 * ak_fw.h. The banks are claimed before READY and released after the
 * checksum, so the program can be started again with a new table. After a
 * restart by an abort it claims its banks again and reports READY. */

/* csrr of mhartid (0xF14) */
static inline uint32_t hart_id(void)
{
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -236" : "=r"(value));
  return value;
}

/* The op code and the descriptor mask are fields of the issue instruction,
 * so every pair the tests use has its own case. */
static void issue(uint32_t control)
{
  switch (control & AK_JOB_CTL_ISSUE_MASK) {
    case 0x01: AK_ISSUE(0, 1, 0, 3); break;
    case 0x02: AK_ISSUE(0, 2, 0, 3); break;
    case 0x03: AK_ISSUE(0, 3, 0, 7); break;
    case 0x04: AK_ISSUE(0, 4, 0, 7); break;
    case 0x05: AK_ISSUE(0, 5, 0, 7); break;
    case 0x06: AK_ISSUE(0, 6, 0, 3); break;
    case 0x07: AK_ISSUE(0, 127, 0, 3); break;
    case 0x11: AK_ISSUE(1, 1, 0, 3); break;
    case 0x12: AK_ISSUE(1, 2, 0, 3); break;
    case 0x13: AK_ISSUE(1, 3, 0, 7); break;
    case 0x14: AK_ISSUE(1, 4, 0, 7); break;
    case 0x15: AK_ISSUE(1, 5, 0, 7); break;
    case 0x16: AK_ISSUE(1, 6, 0, 3); break;
    case 0x17: AK_ISSUE(1, 127, 0, 3); break;
    case 0x21: AK_ISSUE(2, 1, 0, 7); break;
    case 0x22: AK_ISSUE(2, 2, 0, 7); break;
    case 0x23: AK_ISSUE(2, 3, 0, 5); break;
    case 0x24: AK_ISSUE(2, 4, 0, 5); break;
    case 0x25: AK_ISSUE(2, 5, 0, 1); break;
    case 0x26: AK_ISSUE(2, 6, 0, 5); break;
    case 0x27: AK_ISSUE(2, 7, 0, 5); break;
    case 0x28: AK_ISSUE(2, 8, 0, 5); break;
    case 0x29: AK_ISSUE(2, 8, 0, 7); break;
    case 0x31: AK_ISSUE(3, 1, 0, 3); break;
    case 0x81: AK_ISSUE(4, 1, 0, 3); break;
    case 0x82: AK_ISSUE(4, 2, 0, 7); break;
    case 0x83: AK_ISSUE(4, 3, 0, 3); break;
    case 0x84: AK_ISSUE(4, 4, 0, 1); break;
    case 0x85: AK_ISSUE(4, 5, 0, 3); break;
    case 0x86: AK_ISSUE(4, 6, 0, 3); break;
    case 0x90: AK_ISSUE(5, 0, 0, 1); break;
    default: break;
  }
}

static uint32_t checksum(uint32_t banks)
{
  uint32_t sum = 0u;
  for (uint32_t bank = 0u; bank < 16u; bank++) {
    if (!(banks & (1u << bank))) continue;
    for (uint32_t word = 0u; word < AK_JOBS_SUM_WORDS; word++) {
      sum = (sum << 5 | sum >> 27) ^ AK_BANK_WORD(bank, word);
    }
  }
  return sum;
}

/* Runs COUNT rounds of scalar work for contexts that only compete for the
 * controller. A round ends with a yield, or with a wait on the events of
 * the WAIT word when it is not zero. */
static void spin(volatile uint32_t *region)
{
  uint32_t sum = 0u;

  region[AK_JOBS_STATE] = AK_ST_READY;
  for (uint32_t n = 0u; n < region[AK_JOBS_COUNT]; n++) {
    for (uint32_t k = 0u; k < (n & 7u); k++) sum = sum * 33u + k;
    region[AK_JOBS_SUM] = sum;
    if (region[AK_JOBS_WAIT]) ak_wait(region[AK_JOBS_WAIT]);
    else ak_yield();
  }
  region[AK_JOBS_STATE] = AK_ST_DONE;
}

int main(void)
{
  volatile uint32_t *region = (volatile uint32_t *)(uintptr_t)AK_JOBS_REGION(hart_id());
  if (region[AK_JOBS_FLAGS] & AK_JOBS_FLAG_SPIN) {
    spin(region);
    return 0;
  }

  volatile uint32_t *table = region + AK_JOBS_TABLE;
  volatile uint32_t *result = region + AK_JOBS_RESULT;
  uint32_t banks = region[AK_JOBS_BANKS];

  for (uint32_t bank = 0u; bank < 16u; bank++) {
    if (banks & (1u << bank)) ak_claim(bank);
  }
  region[AK_JOBS_STATE] = AK_ST_READY;
  ak_wait(AK_EV_SW);

  /* With REPEAT the table runs again until the testbench clears the flag */
  uint32_t passes = 0u;
  uint32_t previous_out = 0u;
  do {
    for (uint32_t n = 0u; n < region[AK_JOBS_COUNT]; n++) {
      volatile uint32_t *job = table + AK_JOB_WORDS * n;
      uint32_t control = job[7];
      uint32_t out_word = job[2];
      if ((control & AK_JOB_CTL_CHAIN) && n > 0u) {
        uint32_t moved = (result[4 * (n - 1u) + 1] >> 6) & 0x3FFu;
        out_word = (job[2] & ~0x3FFu) | ((previous_out + moved) & 0x3FFu);
      }
      previous_out = out_word;
      AK_SETDESC(0, job[0], job[1]);
      AK_SETDESC(1, out_word, job[3]);
      AK_SETDESC(2, job[4], job[5]);
      AK_SETPARAM(0, job[6]);
      if ((control & AK_JOB_CTL_EXT) && n < AK_JOBS_EXT_MAX) {
        volatile uint32_t *ext = region + AK_JOBS_EXT + 3u * n;
        AK_SETPARAM(1, ext[0]);
        AK_SETPARAM(2, ext[1]);
        AK_SETPARAM(3, ext[2]);
      }
      issue(control);
      ak_vwait(1u << (((control >> 4) & 3u) | ((control >> 5) & 4u)));
      result[4 * n + 0] = AK_VRES(0, 0, 0);
      result[4 * n + 1] = AK_VRES(0, 1, 0);
      result[4 * n + 2] = AK_VRES(0, 2, 1);
      if (region[AK_JOBS_FLAGS] & AK_JOBS_FLAG_YIELD) ak_yield();
    }
    region[AK_JOBS_PASSES] = ++passes;
  } while (region[AK_JOBS_FLAGS] & AK_JOBS_FLAG_REPEAT);

  if (region[AK_JOBS_FLAGS] & AK_JOBS_FLAG_SUM) region[AK_JOBS_SUM] = checksum(banks);
  for (uint32_t bank = 0u; bank < 16u; bank++) {
    if (banks & (1u << bank)) ak_release(bank);
  }
  region[AK_JOBS_STATE] = AK_ST_DONE;
  return 0;
}
