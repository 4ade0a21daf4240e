/* =============================================================================
 * vit_false_detect.c : packet group aborted while the narrowband holds the decoder
 * ============================================================================= */

#include <stdint.h>

#include "vit_fw.h"

/* Narrowband stream, context 0 in group 1 */
#define NB_IN0      4u
#define NB_IN1      5u
#define NB_OUT      6u
#define NB_REC      7u
#define NB_STATE    780u
#define NB_JOBS     3u
#define NB_PATTERN  (0x01u | (0x01u << 8))

/* Packet stream, context 1 in group 2: ring bank 0 of capture channel 0 */
#define PKT_RING    0u
#define PKT_OUT     8u
#define PKT_GROUP   2u
#define PKT_STEPS   1500u
#define PKT_SPIN    40u

static const uint32_t nb_steps[NB_JOBS] = {200u, 400u, 300u};
static uint32_t source_word[32];

/* Started by the testbench at this address. A detect hands the ring to the
 * group, the job decodes whatever the ring holds, and the header is taken as
 * rejected, so the group aborts itself while its job waits or runs. */
void packet_task(void)
{
  uint32_t start;

  ak_wait(AK_EV_DETECT0);
  ak_claim(PKT_OUT);
  VIT_MBOX(20) = 1u;
  AK_SETDESC(0, AK_DESC_W0(0u, 0u, PKT_STEPS / 2u),
             AK_DESC_W1(0u, 1023u, PKT_RING, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(0u, 0u, 64u), AK_DESC_W1(0u, 1023u, PKT_OUT, AK_AM_LINEAR, AK_DIR_WRITE));
  AK_SETPARAM(0, VIT_G0 | (VIT_G1 << 8) | (1u << 16) | (1u << 17));
  AK_SETPARAM(1, PKT_STEPS);
  AK_SETPARAM(2, NB_PATTERN);
  AK_SETPARAM(3, 0u);
  start = cycles();
  AK_ISSUE(AK_UNIT_VIT, VIT_OP_DECODE, 1, 3);
  VIT_MBOX(21) = start;
  while (cycles() - start < PKT_SPIN) {
  }
  VIT_MBOX(20) = 2u;
  VIT_MBOX(23) = cycles();
  ak_abort(PKT_GROUP);
  for (;;) ak_wait(0u);
}

int main(void)
{
  uint32_t first_word[NB_JOBS + 1];
  uint32_t rec_words;
  uint32_t errors = 0u;
  uint32_t bit_index = 0u;
  uint32_t base = 0u;
  uint32_t decoded = 0u;

  ak_claim(NB_IN0);
  ak_claim(NB_IN1);
  ak_claim(NB_OUT);
  ak_claim(NB_REC);
  rec_words = vit_make_block(NB_REC, nb_steps, NB_JOBS, 1u, 0x01u, 0x01u, first_word, source_word);

  /* The testbench starts the packet context, then posts SW */
  VIT_MBOX(19) = (uint32_t)(uintptr_t)&packet_task;
  AK_MBOX_STATE = AK_ST_READY;
  ak_wait(AK_EV_SW);

  for (uint32_t j = 0u; j < NB_JOBS; j++) {
    uint32_t bank = (j & 1u) ? NB_IN1 : NB_IN0;
    uint32_t words = first_word[j + 1] - first_word[j];
    uint32_t p0 = VIT_G0 | (VIT_G1 << 8) | ((j == 0u) << 16) | ((j == NB_JOBS - 1u) << 17)
                | ((j != 0u) << 18);
    for (uint32_t w = 0u; w < words; w++) {
      AK_BANK_WORD(bank, w) = AK_BANK_WORD(NB_REC, first_word[j] + w);
    }
    if (j == 0u) VIT_MBOX(22) = cycles();
    VIT_MBOX(9u + j) = vit_job(bank, words, NB_OUT, base, p0, nb_steps[j], NB_STATE, NB_PATTERN);
    VIT_MBOX(j) = AK_VRES(0, 0, 0);
    VIT_MBOX(3u + j) = AK_VRES(0, 1, 0);
    VIT_MBOX(6u + j) = AK_VRES(0, 2, 1);
    decoded += VIT_MBOX(3u + j);
    base += VIT_ADVANCE(VIT_MBOX(6u + j));
  }

  /* The block's bits are contiguous from word 0 */
  errors = vit_count_errors(NB_OUT, 0u, decoded, &bit_index, source_word);
  VIT_MBOX(12) = rec_words;
  for (uint32_t j = 0u; j <= NB_JOBS; j++) VIT_MBOX(13u + j) = first_word[j];
  VIT_MBOX(17) = errors;
  VIT_MBOX(18) = bit_index;
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
