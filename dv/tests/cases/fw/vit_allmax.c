/* =============================================================================
 * vit_allmax.c : Viterbi blocks of all-maximum soft inputs
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

#define IN_BANK    4u
#define OUT_BANK   6u
#define STEPS      900u
#define IN_WORDS   (2u * STEPS / 4u)
#define OUT_WORDS  ((STEPS + 31u) / 32u)
#define OP_DECODE  1u
#define G0         0x5Bu
#define G1         0x79u
#define RATE_HALF  (0x01u | (0x01u << 8))

/* Per block: status word, result words 0 and 1, bits that differ */
#define MBOX(n)    AK_REG(0x11F40u + 4u * (n))

/* Block 0: every value +31, terminated from state 0, decodes to zeros.
 * Block 1: every value -32, truncated with all states equal, decodes to
 * ones. The best metric grows by 62 or 64 a step, so the 12-bit metrics
 * wrap about fourteen times in each block. */
int main(void)
{
  static const uint32_t fill[2] = {0x1F1F1F1Fu, 0x20202020u};
  static const uint32_t mode[2] = {0u, (1u << 19) | (1u << 20)};
  static const uint32_t expect[2] = {0u, 0xFFFFFFFFu};

  ak_claim(IN_BANK);
  ak_claim(OUT_BANK);

  for (uint32_t block = 0u; block < 2u; block++) {
    uint32_t differ = 0u;
    for (uint32_t w = 0u; w < IN_WORDS; w++) AK_BANK_WORD(IN_BANK, w) = fill[block];
    for (uint32_t w = 0u; w < OUT_WORDS; w++) AK_BANK_WORD(OUT_BANK, w) = 0x5A5A5A5Au;

    AK_SETDESC(0, AK_DESC_W0(0u, 0u, IN_WORDS), AK_DESC_W1(0u, 1023u, IN_BANK, AK_AM_LINEAR, AK_DIR_READ));
    AK_SETDESC(1, AK_DESC_W0(0u, 0u, 40u), AK_DESC_W1(0u, 1023u, OUT_BANK, AK_AM_LINEAR, AK_DIR_WRITE));
    AK_SETPARAM(0, G0 | (G1 << 8) | (1u << 16) | (1u << 17) | mode[block]);
    AK_SETPARAM(1, STEPS);
    AK_SETPARAM(2, RATE_HALF);
    AK_SETPARAM(3, 0u);
    AK_ISSUE(AK_UNIT_VIT, OP_DECODE, 0, 3);
    ak_vwait(1u << AK_UNIT_VIT);
    MBOX(4u * block) = AK_VRES(0, 0, 0);
    MBOX(4u * block + 1u) = AK_VRES(0, 1, 0);
    MBOX(4u * block + 2u) = AK_VRES(0, 2, 1);

    for (uint32_t w = 0u; w < OUT_WORDS; w++) {
      uint32_t want = expect[block];
      if (w == OUT_WORDS - 1u) want &= (1u << (STEPS % 32u)) - 1u;
      for (uint32_t diff = AK_BANK_WORD(OUT_BANK, w) ^ want; diff != 0u; diff &= diff - 1u) differ++;
    }
    MBOX(4u * block + 3u) = differ;
  }
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
