/* =============================================================================
 * vit_decode.c : chained rate 3/4 block through the Viterbi decoder
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

#define IN_BANK0   4u
#define IN_BANK1   5u
#define OUT_BANK   6u
#define REC_BANK   7u
#define STATE_OFF  900u
#define OP_DECODE  1
#define NUM_JOBS   3u
#define MEASURED   1u

#define G0         0x5Bu
#define G1         0x79u
#define PERIOD     3u
#define KEEP0      0x03u
#define KEEP1      0x05u
#define LEVEL      20
#define NOISE_MASK 15u

#define VIT_MBOX(n) AK_REG(0x11F40u + 4u * (n))

static const uint32_t job_steps[NUM_JOBS] = {100u, 900u, 300u};
static const uint32_t job_base[NUM_JOBS] = {0u, 64u, 128u};
static uint32_t source_word[48];

static uint32_t lfsr = 0xACE1u;

static uint32_t next_bit(void)
{
  uint32_t bit = ((lfsr >> 0) ^ (lfsr >> 2) ^ (lfsr >> 3) ^ (lfsr >> 5)) & 1u;
  lfsr = (lfsr >> 1) | (bit << 15);
  return bit;
}

static uint32_t parity7(uint32_t x)
{
  x &= 0x7Fu;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return x & 1u;
}

static uint32_t cycles(void)
{
  uint32_t value;
  /* csrrs value, cycle, x0, as the build has no Zicsr */
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(value));
  return value;
}

/* Soft value of a coded bit: a positive value stands for 0, with a bounded
 * disturbance of -8 to 7 that never flips the sign */
static uint32_t noise_word;
static uint32_t noise_left;

static uint32_t soft(uint32_t coded)
{
  int32_t value;
  if (noise_left == 0u) {
    noise_word = lfsr * 0x9E3779B1u;
    noise_word ^= noise_word >> 15;
    lfsr = lfsr * 1103515245u + 12345u;
    noise_left = 8u;
  }
  value = (coded ? -LEVEL : LEVEL) + (int32_t)(noise_word & NOISE_MASK) - 8;
  noise_word >>= 4;
  noise_left--;
  return (uint32_t)value & 0xFFu;
}

int main(void)
{
  uint32_t total = 0u;
  uint32_t reg = 0u;
  uint32_t value_count = 0u;
  uint32_t packed = 0u;
  uint32_t rec_words = 0u;
  uint32_t job_first_word[NUM_JOBS + 1];
  uint32_t errors = 0u;
  uint32_t bit_index = 0u;
  uint32_t start;
  uint32_t took = 0u;

  ak_claim(IN_BANK0);
  ak_claim(IN_BANK1);
  ak_claim(OUT_BANK);
  ak_claim(REC_BANK);

  /* Source bits, the last six zero, and the punctured soft stream, recorded
   * in REC_BANK with each job's first word */
  for (uint32_t j = 0u; j < NUM_JOBS; j++) total += job_steps[j];
  for (uint32_t w = 0u; w < 48u; w++) source_word[w] = 0u;
  {
    uint32_t t = 0u;
    uint32_t phase = 0u;
    for (uint32_t j = 0u; j < NUM_JOBS; j++) {
      if (value_count != 0u) {
        AK_BANK_WORD(REC_BANK, rec_words++) = packed;
        packed = 0u;
        value_count = 0u;
      }
      job_first_word[j] = rec_words;
      for (uint32_t s = 0u; s < job_steps[j]; s++, t++) {
        uint32_t u = (t + 6u >= total) ? 0u : next_bit();
        source_word[t / 32u] |= u << (t % 32u);
        reg = ((reg >> 1) | (u << 6)) & 0x7Fu;
        for (uint32_t c = 0u; c < 2u; c++) {
          uint32_t keep = (c == 0u) ? (KEEP0 >> phase) & 1u : (KEEP1 >> phase) & 1u;
          if (!keep) continue;
          packed |= soft(parity7(reg & (c == 0u ? G0 : G1))) << (8u * value_count);
          if (++value_count == 4u) {
            AK_BANK_WORD(REC_BANK, rec_words++) = packed;
            packed = 0u;
            value_count = 0u;
          }
        }
        phase = (phase == PERIOD - 1u) ? 0u : phase + 1u;
      }
    }
    if (value_count != 0u) AK_BANK_WORD(REC_BANK, rec_words++) = packed;
    job_first_word[NUM_JOBS] = rec_words;
  }

  /* Jobs first, continue and last, input banks alternating */
  for (uint32_t j = 0u; j < NUM_JOBS; j++) {
    uint32_t bank = (j & 1u) ? IN_BANK1 : IN_BANK0;
    uint32_t words = job_first_word[j + 1] - job_first_word[j];
    uint32_t p0 = G0 | (G1 << 8) | ((j == 0u) << 16) | ((j == NUM_JOBS - 1u) << 17) | ((j != 0u) << 18);
    for (uint32_t w = 0u; w < words; w++) {
      AK_BANK_WORD(bank, w) = AK_BANK_WORD(REC_BANK, job_first_word[j] + w);
    }
    AK_SETDESC(0, AK_DESC_W0(0u, 0u, words), AK_DESC_W1(0u, 1023u, bank, AK_AM_LINEAR, AK_DIR_READ));
    AK_SETDESC(1, AK_DESC_W0(job_base[j], 0u, 40u),
               AK_DESC_W1(0u, 1023u, OUT_BANK, AK_AM_LINEAR, AK_DIR_WRITE));
    AK_SETPARAM(0, p0);
    AK_SETPARAM(1, job_steps[j] | (STATE_OFF << 16));
    AK_SETPARAM(2, KEEP0 | (KEEP1 << 8) | ((PERIOD - 1u) << 16));
    AK_SETPARAM(3, 0u);
    start = cycles();
    AK_ISSUE(AK_UNIT_VIT, OP_DECODE, 0, 3);
    ak_vwait(1u << AK_UNIT_VIT);
    if (j == MEASURED) took = cycles() - start;
    VIT_MBOX(j) = AK_VRES(0, 0, 0);
    VIT_MBOX(3u + j) = AK_VRES(0, 1, 0);
    VIT_MBOX(6u + j) = AK_VRES(0, 2, 1);
  }

  /* Decoded bits against the source, job by job */
  for (uint32_t j = 0u; j < NUM_JOBS; j++) {
    uint32_t count = VIT_MBOX(3u + j);
    uint32_t word = 0u;
    for (uint32_t i = 0u; i < count; i++, bit_index++) {
      if ((i & 31u) == 0u) word = AK_BANK_WORD(OUT_BANK, job_base[j] + (i >> 5));
      if (((word >> (i & 31u)) & 1u) != ((source_word[bit_index >> 5] >> (bit_index & 31u)) & 1u)) {
        errors++;
      }
    }
  }

  VIT_MBOX(9) = took;
  VIT_MBOX(10) = errors;
  VIT_MBOX(11) = bit_index;
  VIT_MBOX(12) = rec_words;
  for (uint32_t j = 0u; j <= NUM_JOBS; j++) VIT_MBOX(13u + j) = job_first_word[j];
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
