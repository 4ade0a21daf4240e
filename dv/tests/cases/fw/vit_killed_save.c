/* =============================================================================
 * vit_killed_save.c : Viterbi chain with its save killed, then restarted
 * ============================================================================= */

#include <stdint.h>

#include "vit_fw.h"

#define IN_BANK    4u
#define OUT_BANK   6u
#define REC_BANK   7u
#define STATE_OFF  780u
#define NUM_JOBS   3u
#define GROUP      1u
#define POLLS      4000u
#define MARKER     0x7E11u
#define PATTERN    (0x03u | (0x05u << 8) | (2u << 16))

/* Mailbox words, from 0x1_1F40 */
#define MB_KILLED      0u    /* status, result 0, result 1 of the job issued again */
#define MB_CHAIN       3u    /* status word of each job of the restarted chain */
#define MB_ERRORS      6u
#define MB_BITS        7u
#define MB_FIRST       8u    /* status word of the first job before the kill */
#define MB_HEADER      9u    /* header word seen when the save had begun */
#define MB_POLLS       10u
#define MB_PHASE       11u
#define MB_ADVANCE     12u   /* A of the first job, the continue job's output base */

static const uint32_t job_steps[NUM_JOBS] = {60u, 300u, 100u};
static uint32_t source_word[16];

static uint32_t job_flags(uint32_t j)
{
  return VIT_G0 | (VIT_G1 << 8) | ((j == 0u) << 16) | ((j == NUM_JOBS - 1u) << 17) | ((j != 0u) << 18);
}

static uint32_t load_input(uint32_t j, const uint32_t *first_word)
{
  uint32_t words = first_word[j + 1] - first_word[j];
  for (uint32_t w = 0u; w < words; w++) AK_BANK_WORD(IN_BANK, w) = AK_BANK_WORD(REC_BANK, first_word[j] + w);
  return words;
}

/* The same soft stream and source bits on every start */
static void make_block(uint32_t *first_word)
{
  lfsr = 0xACE1u;
  noise_left = 0u;
  vit_make_block(REC_BANK, job_steps, NUM_JOBS, 3u, 0x03u, 0x05u, first_word, source_word);
}

/* First start: the first job completes, and the continue job is issued and
 * killed by an abort of the own group as soon as its save has overwritten
 * the marker of the state area, so the save is stopped between its first
 * beat and its second pass. */
static void kill_in_save(const uint32_t *first_word)
{
  uint32_t words;
  uint32_t header = 0u;
  uint32_t polls;

  words = load_input(0u, first_word);
  vit_job(IN_BANK, words, OUT_BANK, 0u, job_flags(0u), job_steps[0], STATE_OFF, PATTERN);
  VIT_MBOX(MB_FIRST) = AK_VRES(0, 0, 0);
  VIT_MBOX(MB_ADVANCE) = VIT_ADVANCE(AK_VRES(0, 2, 1));
  words = load_input(1u, first_word);
  VIT_MBOX(MB_PHASE) = 1u;

  AK_SETDESC(0, AK_DESC_W0(0u, 0u, words), AK_DESC_W1(0u, 1023u, IN_BANK, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(VIT_MBOX(MB_ADVANCE), 0u, 40u),
             AK_DESC_W1(0u, 1023u, OUT_BANK, AK_AM_LINEAR, AK_DIR_WRITE));
  AK_SETPARAM(0, job_flags(1u));
  AK_SETPARAM(1, job_steps[1] | (STATE_OFF << 16));
  AK_SETPARAM(2, PATTERN);
  AK_SETPARAM(3, 0u);
  AK_ISSUE(AK_UNIT_VIT, VIT_OP_DECODE, 0, 3);
  for (polls = 0u; polls < POLLS; polls++) {
    header = AK_BANK_WORD(OUT_BANK, STATE_OFF);
    if ((header >> 16) != MARKER) break;
  }
  VIT_MBOX(MB_HEADER) = header;
  VIT_MBOX(MB_POLLS) = polls;
  ak_abort(GROUP);
}

int main(void)
{
  uint32_t first_word[NUM_JOBS + 1];
  uint32_t words;
  uint32_t base = 0u;
  uint32_t decoded = 0u;
  uint32_t bit_index = 0u;

  ak_claim(IN_BANK);
  ak_claim(OUT_BANK);
  ak_claim(REC_BANK);
  make_block(first_word);
  if (VIT_MBOX(MB_PHASE) == 0u) {
    kill_in_save(first_word);
    return 0;
  }

  /* Restarted: the continue job again on the area the killed save left */
  words = load_input(1u, first_word);
  vit_job(IN_BANK, words, OUT_BANK, VIT_MBOX(MB_ADVANCE), job_flags(1u), job_steps[1], STATE_OFF, PATTERN);
  VIT_MBOX(MB_KILLED) = AK_VRES(0, 0, 0);
  VIT_MBOX(MB_KILLED + 1u) = AK_VRES(0, 1, 0);
  VIT_MBOX(MB_KILLED + 2u) = AK_VRES(0, 2, 1);

  /* The chain again from its first job */
  for (uint32_t j = 0u; j < NUM_JOBS; j++) {
    words = load_input(j, first_word);
    vit_job(IN_BANK, words, OUT_BANK, base, job_flags(j), job_steps[j], STATE_OFF, PATTERN);
    VIT_MBOX(MB_CHAIN + j) = AK_VRES(0, 0, 0);
    decoded += AK_VRES(0, 1, 0);
    base += VIT_ADVANCE(AK_VRES(0, 2, 1));
  }
  VIT_MBOX(MB_ERRORS) = vit_count_errors(OUT_BANK, 0u, decoded, &bit_index, source_word);
  VIT_MBOX(MB_BITS) = bit_index;
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
