/* =============================================================================
 * vit_fw.h : soft input generation for the Viterbi firmware tests
 * ============================================================================= */

#ifndef VIT_FW_H
#define VIT_FW_H

#include <stdint.h>

#include "ak_fw.h"

#define VIT_OP_DECODE 1
#define VIT_G0        0x5Bu
#define VIT_G1        0x79u
#define VIT_LEVEL     20
#define VIT_NOISE     15u

#define VIT_MBOX(n) AK_REG(0x11F40u + 4u * (n))

/* Words by which the next job of a chain moves its output base on */
#define VIT_ADVANCE(result1) (((result1) >> 6) & 0x3FFu)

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
  value = (coded ? -VIT_LEVEL : VIT_LEVEL) + (int32_t)(noise_word & VIT_NOISE) - 8;
  noise_word >>= 4;
  noise_left--;
  return (uint32_t)value & 0xFFu;
}

/* Punctured soft stream of a terminated block, recorded in rec_bank. Each
 * job's first word is in first_word[j], and first_word[jobs] is the end. The
 * source bits go to source[]. */
static uint32_t vit_make_block(uint32_t rec_bank, const uint32_t *steps, uint32_t jobs,
                               uint32_t period, uint32_t keep0, uint32_t keep1,
                               uint32_t *first_word, uint32_t *source)
{
  uint32_t total = 0u;
  uint32_t reg = 0u;
  uint32_t count = 0u;
  uint32_t packed = 0u;
  uint32_t words = 0u;
  uint32_t phase = 0u;
  uint32_t t = 0u;

  for (uint32_t j = 0u; j < jobs; j++) total += steps[j];
  for (uint32_t w = 0u; w < (total + 31u) / 32u; w++) source[w] = 0u;
  for (uint32_t j = 0u; j < jobs; j++) {
    if (count != 0u) {
      AK_BANK_WORD(rec_bank, words++) = packed;
      packed = 0u;
      count = 0u;
    }
    first_word[j] = words;
    for (uint32_t s = 0u; s < steps[j]; s++, t++) {
      uint32_t u = (t + 6u >= total) ? 0u : next_bit();
      source[t >> 5] |= u << (t & 31u);
      reg = ((reg >> 1) | (u << 6)) & 0x7Fu;
      for (uint32_t c = 0u; c < 2u; c++) {
        uint32_t keep = (c == 0u) ? (keep0 >> phase) & 1u : (keep1 >> phase) & 1u;
        if (!keep) continue;
        packed |= soft(parity7(reg & (c == 0u ? VIT_G0 : VIT_G1))) << (8u * count);
        if (++count == 4u) {
          AK_BANK_WORD(rec_bank, words++) = packed;
          packed = 0u;
          count = 0u;
        }
      }
      phase = (phase == period - 1u) ? 0u : phase + 1u;
    }
  }
  if (count != 0u) AK_BANK_WORD(rec_bank, words++) = packed;
  first_word[jobs] = words;
  return words;
}

/* Decoded bits of consecutive jobs against the source */
static uint32_t vit_count_errors(uint32_t out_bank, uint32_t base, uint32_t count,
                                 uint32_t *bit_index, const uint32_t *source)
{
  uint32_t errors = 0u;
  uint32_t word = 0u;
  for (uint32_t i = 0u; i < count; i++, (*bit_index)++) {
    uint32_t b = *bit_index;
    if ((i & 31u) == 0u) word = AK_BANK_WORD(out_bank, base + (i >> 5));
    if (((word >> (i & 31u)) & 1u) != ((source[b >> 5] >> (b & 31u)) & 1u)) errors++;
  }
  return errors;
}

/* One chained job: descriptors, parameters, issue and wait. Returns the
 * cycles from the issue to the return of vwait. */
static uint32_t vit_job(uint32_t in_bank, uint32_t words, uint32_t out_bank, uint32_t out_base,
                        uint32_t p0, uint32_t steps, uint32_t state_off, uint32_t p2)
{
  uint32_t start;
  AK_SETDESC(0, AK_DESC_W0(0u, 0u, words), AK_DESC_W1(0u, 1023u, in_bank, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(out_base, 0u, 40u),
             AK_DESC_W1(0u, 1023u, out_bank, AK_AM_LINEAR, AK_DIR_WRITE));
  AK_SETPARAM(0, p0);
  AK_SETPARAM(1, steps | (state_off << 16));
  AK_SETPARAM(2, p2);
  AK_SETPARAM(3, 0u);
  start = cycles();
  AK_ISSUE(AK_UNIT_VIT, VIT_OP_DECODE, 0, 3);
  ak_vwait(1u << AK_UNIT_VIT);
  return cycles() - start;
}

#endif /* VIT_FW_H */
