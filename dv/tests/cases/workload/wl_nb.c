/* =============================================================================
 * wl_nb.c : narrowband burst receive program
 * ============================================================================= */

#include <stdint.h>

#include "wl_fw.h"

#define SPS              2u
#define PERIOD           16u                     /* preamble period in samples */
#define SYNC_BITS        32u
#define SYNC_WORD        0x6B2E91D3u
#define SYNC_SAMPLES     (SPS * SYNC_BITS)
#define PREAMBLE_SAMPLES 128u
#define PREAMBLE_PATTERN 0xE8u                   /* symbols -1 (bit 1) of one period, first at bit 0 */
#define HEADER_SYMBOLS   44u
#define PRE              48u
#define COARSE_COUNT     80u
#define SEARCH_FIRST     128u
#define SEARCH           64u
#define MAX_LENGTH       24u
#define CYCLES_PER_SAMPLE 180u
/* A burst must be done within this many cycles of its last sample */
#define BURST_LATENCY    20000u

/* Bank layout */
#define S_ROT            0u      /* SYM: rotated samples, then symbols */
#define S_BITS           640u    /* SYM: decoded bits */
#define B_LLR            0u      /* BITS: LLRs */
#define B_PREAMBLE       768u    /* BITS: preamble template */
#define B_TEMPLATE       960u    /* BITS: sync template */

static uint32_t bursts __attribute__((section(".data"))) = 0;
static uint32_t templates_ready __attribute__((section(".data"))) = 0;

/* Ring index just past the last burst decoded, and whether there is one */
static uint32_t last_end __attribute__((section(".data"))) = 0;
static uint32_t have_last __attribute__((section(".data"))) = 0;

/* Deadline of the burst's payload, met at done, and whether the burst
 * armed it */
static uint32_t burst_deadline;
static uint32_t burst_armed;

/* The sync word and the preamble, one sample a half symbol, I only, Q14 */
static void build_template(void)
{
  uint32_t bit;
  uint32_t sample;

  /* The templates stay in their bank through an abort, which only returns
   * it to the free pool, so an abort restart does not write them again. */
  if (templates_ready) {
    return;
  }
  templates_ready = 1u;

  for (bit = 0; bit < SYNC_BITS; bit++) {
    uint32_t value = ((SYNC_WORD >> bit) & 1u) ? 0x0000C000u : 0x00004000u;
    AK_BANK_WORD(WL_B_NB_BITS, B_TEMPLATE + SPS * bit) = value;
    AK_BANK_WORD(WL_B_NB_BITS, B_TEMPLATE + SPS * bit + 1u) = value;
  }
  for (sample = 0; sample < PREAMBLE_SAMPLES; sample++) {
    uint32_t symbol = (sample / SPS) & 7u;
    AK_BANK_WORD(WL_B_NB_BITS, B_PREAMBLE + sample) = ((PREAMBLE_PATTERN >> symbol) & 1u) ? 0x0000C000u : 0x00004000u;
  }
}

/* One sample a symbol, turned by the offset and the sync phase, demapped
 * and decoded; returns the CRC verdict */
static uint32_t symbols(uint32_t first, uint32_t count, uint32_t freq, uint32_t phase, uint32_t spacing,
                        uint32_t bits_per, uint32_t info_bits)
{
  uint32_t llrs = count * bits_per;
  uint32_t k = wl_log2(spacing + 1u) > 2u ? wl_log2(spacing + 1u) - 2u : 0u;

  wl_rot_ring(WL_RING_NB, first, SPS, WL_B_NB_SYM, S_ROT, count, SPS * freq, phase, 0u);
  ak_vwait(1u << AK_UNIT_CALU);

  AK_SETDESC(0, wl_w0(S_ROT, 0u, count), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(B_LLR, 0u, (llrs + 3u) / 4u), wl_lin(WL_B_NB_BITS, AK_DIR_WRITE));
  AK_SETPARAM(0, (bits_per == 1u ? CALU_MOD_BPSK : CALU_MOD_QPSK) | CALU_K(k));
  AK_SETPARAM(1, (spacing & 0xFFFFu) | (1u << 16));
  AK_ISSUE(AK_UNIT_CALU, CALU_DEMAP, 0, 5);
  ak_vwait(1u << AK_UNIT_CALU);

  AK_SETDESC(0, wl_w0(B_LLR, 0u, (llrs + 3u) / 4u), wl_lin(WL_B_NB_BITS, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(S_BITS, 0u, 64u), AK_DESC_W1(S_BITS, 1023u, WL_B_NB_SYM, AK_AM_LINEAR, AK_DIR_WRITE));
  AK_SETPARAM(0, VIT_POLY_133_171 | VIT_FIRST | VIT_LAST);
  AK_SETPARAM(1, info_bits);
  AK_SETPARAM(2, VIT_PUNCT_12);
  AK_ISSUE(AK_UNIT_VIT, VIT_DECODE, 0, 3);
  ak_vwait(1u << AK_UNIT_VIT);
  if (((AK_VRES(0, 0, 0) >> 4) & 7u) != 0u || (uint32_t)WL_RES(0, 0) != info_bits) {
    return 0u;
  }

  if (bits_per == 1u) {
    return wl_crc_check(WL_B_NB_SYM, S_BITS, 8u, 8u, 0x07u, 0u, 0u);
  }
  return wl_crc_check(WL_B_NB_SYM, S_BITS, info_bits - 22u, 16u, 0x1021u, 0xFFFFu, 0u);
}

/* Sync correlation at lags first, first + step, ... as DOT jobs, four at
 * a time in the four result slots. The narrowband group keeps two banks,
 * and a CORR job would need a third for its output. Returns the best lag
 * and its correlation word. */
static uint32_t search(uint32_t first, uint32_t count, uint32_t step, uint32_t *best_word)
{
  uint32_t lag;
  uint32_t best = first;
  uint32_t best_magnitude = 0;
  uint32_t word[4];
  uint32_t k;

  for (lag = first; lag < first + count * step; lag += 4u * step) {
    /* The dot products are often done by the time they are waited for, so
     * the controller is offered to an earlier deadline at every batch. */
    ak_yield();
    for (k = 0; k < 4u; k++) {
      AK_SETDESC(0, wl_w0(S_ROT + lag + k * step, 0u, SYNC_SAMPLES), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
      AK_SETDESC(1, wl_w0(B_TEMPLATE, 0u, SYNC_SAMPLES), wl_lin(WL_B_NB_BITS, AK_DIR_READ));
      AK_SETPARAM(0, CMAC_SHIFT(19) | CMAC_CONJ);
      switch (k) {
        case 0: AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 0, 3); break;
        case 1: AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 1, 3); break;
        case 2: AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 2, 3); break;
        default: AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 3, 3); break;
      }
    }
    ak_vwait(1u << AK_UNIT_CMAC1);
    word[0] = AK_VRES(0, 1, 1);
    word[1] = AK_VRES(1, 1, 1);
    word[2] = AK_VRES(2, 1, 1);
    word[3] = AK_VRES(3, 1, 1);
    for (k = 0; k < 4u && lag + k * step < first + count * step; k++) {
      uint32_t magnitude = wl_magnitude((int16_t)(word[k] & 0xFFFFu), (int16_t)(word[k] >> 16));
      if (magnitude > best_magnitude) {
        best_magnitude = magnitude;
        best = lag + k * step;
        *best_word = word[k];
      }
    }
  }
  return best;
}

static uint32_t rearm_for(uint32_t last_sample)
{
  uint32_t wr = AK_CAP_WRIDX(WL_CHAN_NB) & 0xFFFFu;
  int32_t ahead = (int16_t)(last_sample - wr);
  int32_t cycles = ahead * (int32_t)CYCLES_PER_SAMPLE + (int32_t)BURST_LATENCY;

  return wl_rearm(cycles > 0 ? (uint32_t)cycles : 1u);
}

static void burst(void)
{
  uint32_t start;
  uint32_t trig;
  uint32_t from;
  int32_t re;
  int32_t im;
  uint32_t freq;
  uint32_t lag;
  uint32_t peak = 0;
  uint32_t sync;
  uint32_t phase;
  uint32_t spacing;
  uint32_t length;
  uint32_t crc_ok;
  uint32_t index;
  uint32_t header_deadline;
  uint32_t held;
  uint32_t missing;
  uint32_t oldest;
  uint32_t k;

  /* A second fire inside a burst already decoded was held while the ring
   * was out, and is dropped here rather than decoding the burst twice. */
  trig = AK_CAP_TRIGIDX(WL_CHAN_NB) & 0xFFFFu;
  if (have_last && (int16_t)(trig - last_end) < 0) {
    return;
  }
  index = bursts++;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(start));
  from = trig - PRE;
  held = (trig - AK_CAP_REL(WL_CHAN_NB)) & 0xFFFFu;
  missing = held < PRE ? PRE - held : 0u;
  oldest = from + missing;
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_DETECT, 0u, 0u, 0u, start);

  /* offset from the preamble period */
  /* The trigger comes early in the preamble, so the samples from it on
   * are all preamble. The ring is released only up to the oldest sample
   * that the sync rotation reads, because a release past it makes the
   * next release fail and that wait's watermark come PRE samples late. */
  (void)wl_ring_wait(WL_CHAN_NB, oldest, trig + COARSE_COUNT + PERIOD - oldest, AK_EV_WMARK1);
  wl_dot_ring(AK_UNIT_CMAC1, WL_RING_NB, trig, PERIOD, WL_B_NB_BITS, COARSE_COUNT, 18u, &re, &im);
  freq = (uint32_t)(-(wl_atan2(im, re) / (int32_t)PERIOD));
  ak_yield();

  /* sync word: correlation peak of the turned samples gives timing, phase
   * and amplitude */
  (void)wl_ring_wait(WL_CHAN_NB, oldest, from + SEARCH_FIRST + SEARCH + SYNC_SAMPLES + 2u - oldest, AK_EV_WMARK1);
  /* A trigger less than PRE samples after the channel was enabled keeps a
   * shorter history (ak_dfe section 3.5), and the ring words before it were
   * never written. Their places are zeroed and the rotation starts at the
   * oldest sample held, with its phase advanced to match. */
  for (k = 0; k < missing; k++) {
    AK_BANK_WORD(WL_B_NB_SYM, S_ROT + k) = 0u;
  }
  wl_rot_ring(WL_RING_NB, oldest, 1u, WL_B_NB_SYM, S_ROT + missing,
              SEARCH_FIRST + SEARCH + SYNC_SAMPLES + 2u - missing, freq, freq * missing, 0u);
  ak_vwait(1u << AK_UNIT_CALU);
  /* Every lag is tried, because with two samples a symbol a search at
   * every other lag can land half a symbol off the true peak, where a
   * preamble alignment may correlate more. The detector fires 16 to 30
   * samples into the preamble (measured on the workload seeds), so the
   * sync word lies 146 to 160 samples after the start of the search, and
   * lags 128 to 191 are tried. */
  lag = search(SEARCH_FIRST, SEARCH, 1u, &peak);
  re = (int16_t)(peak & 0xFFFFu);
  im = (int16_t)(peak >> 16);
  sync = from + lag;
  /* The peak is sum x conj(t) over 64 samples of the Q14 template, shifted
   * right by 19, so the symbol amplitude is half the peak magnitude. */
  spacing = wl_magnitude(re, im) / 2u;
  phase = (uint32_t)(-wl_atan2(im, re));

  /* The preamble right before the sync word gives the residual offset from
   * the turn between its middle and that of the sync word, 96 samples on.
   * The phase above holds at the middle of the sync word, so the correction
   * turns about that point. */
  {
    uint32_t word;
    int32_t pre_re;
    int32_t pre_im;
    int32_t fix;

    AK_SETDESC(0, wl_w0(S_ROT + lag - PREAMBLE_SAMPLES, 0u, PREAMBLE_SAMPLES), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
    AK_SETDESC(1, wl_w0(B_PREAMBLE, 0u, PREAMBLE_SAMPLES), wl_lin(WL_B_NB_BITS, AK_DIR_READ));
    AK_SETPARAM(0, CMAC_SHIFT(20) | CMAC_CONJ);
    AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 0, 3);
    ak_vwait(1u << AK_UNIT_CMAC1);
    word = AK_VRES(0, 1, 1);
    pre_re = (int16_t)(word & 0xFFFFu);
    pre_im = (int16_t)(word >> 16);
    fix = -(wl_atan2(im * pre_re - re * pre_im, re * pre_re + im * pre_im) /
            (int32_t)((PREAMBLE_SAMPLES + SYNC_SAMPLES) / 2u));
    freq += (uint32_t)fix;
    phase -= (uint32_t)fix * (lag + SYNC_SAMPLES / 2u);
  }
  ak_yield();
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_SYNC, 0u, 0u, 0u, start);

  /* header: BPSK, rate 1/2, length and CRC-8 */
  header_deadline = rearm_for(sync + SYNC_SAMPLES + SPS * HEADER_SYMBOLS);
  (void)wl_ring_wait(WL_CHAN_NB, sync + SYNC_SAMPLES, SPS * HEADER_SYMBOLS, AK_EV_WMARK1);
  crc_ok = symbols(sync + SYNC_SAMPLES, HEADER_SYMBOLS, freq, phase + freq * (lag + SYNC_SAMPLES), spacing, 1u,
                   HEADER_SYMBOLS / 2u);
  length = AK_BANK_WORD(WL_B_NB_SYM, S_BITS) & 0xFFu;
  if (!crc_ok || length == 0u || length > MAX_LENGTH) {
    wl_record(WL_CHAN_NB, index, trig, WL_STAGE_REJECT, 0u, length, 0u, start);
    ak_abort(WL_GROUP_NB);
  }
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_HEADER, 0u, length, 0u, start);

  /* payload: QPSK, rate 1/2, one symbol a bit */
  {
    uint32_t info = 8u * length + 16u + 6u;
    uint32_t first = sync + SYNC_SAMPLES + SPS * HEADER_SYMBOLS;

    wl_slack(WL_KIND_NB_HEADER, header_deadline);
    burst_deadline = rearm_for(first + SPS * info);
    burst_armed = 1u;
    (void)wl_ring_wait(WL_CHAN_NB, first, SPS * info, AK_EV_WMARK1);
    crc_ok = symbols(first, info, freq, phase + freq * (first - from), (spacing * 23170u) >> 15, 2u, info);
    AK_CAP_REL(WL_CHAN_NB) = (first + SPS * info) & 0xFFFFu;
    last_end = (first + SPS * info) & 0xFFFFu;
    have_last = 1u;
  }
  if (crc_ok) {
    crc_ok = wl_dma_out(WL_B_NB_SYM, S_BITS, length, WL_SYS_NB + WL_SYS_SLOT * (index % WL_RECORD_MAX)) == 0u;
  }
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_DONE, 0u, length, crc_ok, start);
}

void wl_nb_task(void)
{
  ak_claim(WL_B_NB_SYM);
  ak_claim(WL_B_NB_BITS);
  if (!templates_ready) {
    wl_slack_clear(WL_KIND_NB_HEADER, WL_KIND_NB_BURST);
  }
  build_template();

  if ((AK_CAP_STAT(WL_CHAN_NB) & 7u) == 0u) {
    AK_CAP_CFG(WL_CHAN_NB) = (1u << 4) | (WL_GROUP_NB << 8);
    AK_CAP_BANKS(WL_CHAN_NB) = WL_RING_NB << 16;
    AK_CAP_PRE(WL_CHAN_NB) = PRE;
    AK_CAP_WMARK(WL_CHAN_NB) = 0u;
    /* Port 4, delay 16, window 32, no power gate (as for OFDM) */
    AK_REG(AK_CAP_BASE(WL_CHAN_NB) + 0x30u) = 4u | (1u << 4) | (PERIOD << 8) | (8u << 24);
    AK_REG(AK_CAP_BASE(WL_CHAN_NB) + 0x34u) = 150u | (120u << 8) | (0u << 16) | (12u << 24);
    AK_CAP_CTRL(WL_CHAN_NB) = 1u;
  }

  for (;;) {
    (void)ak_wait(AK_EV_DETECT1);
    burst_armed = 0u;
    burst();
    /* Done comes before the ring goes back, because a trigger held from
     * inside the burst is applied at the return, and its detect arms the
     * group again, which done would then disarm and measure. */
    if (burst_armed) {
      wl_slack(WL_KIND_NB_BURST, burst_deadline);
    }
    ak_done();
    ak_release(WL_RING_NB);
  }
}
