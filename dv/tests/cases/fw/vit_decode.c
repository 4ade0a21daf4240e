/* =============================================================================
 * vit_decode.c : chained rate 3/4 block through the Viterbi decoder
 * ============================================================================= */

#include <stdint.h>

#include "vit_fw.h"

#define IN_BANK0   4u
#define IN_BANK1   5u
#define OUT_BANK   6u
#define REC_BANK   7u
#define STATE_OFF  780u
#define NUM_JOBS   3u
#define MEASURED   1u
#define PATTERN    (0x03u | (0x05u << 8) | (2u << 16))

static const uint32_t job_steps[NUM_JOBS] = {100u, 900u, 300u};
static uint32_t source_word[48];

int main(void)
{
  uint32_t first_word[NUM_JOBS + 1];
  uint32_t rec_words;
  uint32_t errors = 0u;
  uint32_t bit_index = 0u;
  uint32_t took = 0u;
  uint32_t base = 0u;
  uint32_t decoded = 0u;

  ak_claim(IN_BANK0);
  ak_claim(IN_BANK1);
  ak_claim(OUT_BANK);
  ak_claim(REC_BANK);
  rec_words = vit_make_block(REC_BANK, job_steps, NUM_JOBS, 3u, 0x03u, 0x05u, first_word,
                             source_word);

  /* Jobs first, continue and last, input banks alternating */
  for (uint32_t j = 0u; j < NUM_JOBS; j++) {
    uint32_t bank = (j & 1u) ? IN_BANK1 : IN_BANK0;
    uint32_t words = first_word[j + 1] - first_word[j];
    uint32_t p0 = VIT_G0 | (VIT_G1 << 8) | ((j == 0u) << 16) | ((j == NUM_JOBS - 1u) << 17)
                | ((j != 0u) << 18);
    uint32_t took_job;
    for (uint32_t w = 0u; w < words; w++) {
      AK_BANK_WORD(bank, w) = AK_BANK_WORD(REC_BANK, first_word[j] + w);
    }
    took_job = vit_job(bank, words, OUT_BANK, base, p0, job_steps[j], STATE_OFF, PATTERN);
    if (j == MEASURED) took = took_job;
    VIT_MBOX(j) = AK_VRES(0, 0, 0);
    VIT_MBOX(3u + j) = AK_VRES(0, 1, 0);
    VIT_MBOX(6u + j) = AK_VRES(0, 2, 1);
    decoded += VIT_MBOX(3u + j);
    base += VIT_ADVANCE(VIT_MBOX(6u + j));
  }

  /* The block's bits are contiguous from word 0 */
  errors = vit_count_errors(OUT_BANK, 0u, decoded, &bit_index, source_word);

  VIT_MBOX(9) = took;
  VIT_MBOX(10) = errors;
  VIT_MBOX(11) = bit_index;
  VIT_MBOX(12) = rec_words;
  for (uint32_t j = 0u; j <= NUM_JOBS; j++) VIT_MBOX(13u + j) = first_word[j];
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
