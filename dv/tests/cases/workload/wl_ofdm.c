/* =============================================================================
 * wl_ofdm.c : four-antenna OFDM receive program
 * ============================================================================= */

#include <stdint.h>

#include "wl_fw.h"

#define N            256u
#define CP           32u
#define SYMBOL       (N + CP)
#define ANTENNAS     4u
#define SHORT_PERIOD 32u
#define USED         208u
#define DATA         200u
#define PILOTS       8u
#define BACKOFF      4u
#define SEARCH       256u
#define SEARCH_FROM  128u    /* from the trigger index */
#define COARSE_FROM  64u     /* before the trigger index, inside the history */
#define TEMPLATE     64u
#define CYCLES_PER_SAMPLE 9u
/* Each symbol must be done two symbol times after its last sample arrives */
#define SYMBOL_LATENCY    (2u * SYMBOL * CYCLES_PER_SAMPLE)

/* Table bank layout */
#define T_LONG_SIGN  0u      /* 256 words, long training value per bin */
#define T_TEMPLATE   256u    /* 256 words, long training symbol in time */
#define T_DATA_IDX   512u    /* 200 words, data bins in carrier order */
#define T_PILOT_IDX  768u    /* 8 words, pilot bins */
#define T_GAIN       0u      /* in the channel bank after the four estimates */

/* Rate table: bits a subcarrier, puncturing, data bits a symbol */
static const uint8_t  rate_bits[7]  = {1, 2, 2, 4, 4, 6, 6};
static const uint8_t  rate_punct[7] = {VIT_PUNCT_12, VIT_PUNCT_12, VIT_PUNCT_34, VIT_PUNCT_12,
                                       VIT_PUNCT_34, VIT_PUNCT_23, VIT_PUNCT_34};
static const uint16_t rate_dbps[7]  = {100, 200, 300, 400, 600, 800, 900};

static uint32_t packets __attribute__((section(".data"))) = 0;

/* ============================================================================
 * Tables
 * ============================================================================ */

static int carrier_of(uint32_t used)
{
  return (used < 104u) ? (int)used - 104 : (int)used - 103;
}

static int is_pilot(int carrier)
{
  int magnitude = carrier < 0 ? -carrier : carrier;
  return magnitude == 13 || magnitude == 39 || magnitude == 65 || magnitude == 91;
}

/* Long training signs from the x^7 + x^4 + 1 sequence with seed 0x2B, the
 * data and pilot index tables, and the time-domain template by an inverse
 * FFT of the long training bins */
static void build_tables(void)
{
  uint32_t state = 0x2Bu;
  uint32_t used;
  uint32_t data = 0;
  uint32_t pilot = 0;
  uint32_t bin;

  for (bin = 0; bin < N; bin++) {
    AK_BANK_WORD(WL_B_TABLE, T_LONG_SIGN + bin) = 0;
  }
  for (used = 0; used < USED; used++) {
    uint32_t bit = ((state >> 6) ^ (state >> 3)) & 1u;
    int carrier = carrier_of(used);

    state = ((state << 1) | bit) & 0x7Fu;
    bin = (uint32_t)carrier & (N - 1u);
    AK_BANK_WORD(WL_B_TABLE, T_LONG_SIGN + bin) = bit ? 0x0000C000u : 0x00004000u;
    if (is_pilot(carrier)) {
      AK_BANK_WORD(WL_B_TABLE, T_PILOT_IDX + pilot++) = bin;
    } else {
      AK_BANK_WORD(WL_B_TABLE, T_DATA_IDX + data++) = bin;
    }
  }

  for (bin = 0; bin < N; bin++) {
    AK_BANK_WORD(WL_B_FFT0, bin) = AK_BANK_WORD(WL_B_TABLE, T_LONG_SIGN + bin);
  }
  AK_SETDESC(0, wl_w0(0u, 0u, N), wl_lin(WL_B_FFT0, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(0u, AK_FFT_STEP(4u, 0u, 0u), N),
             AK_DESC_W1(0u, N - 1u, WL_B_WORK0, AK_AM_FFT, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_FFT_256_SCAN | 0x4u);
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_FFT, 0, 3);
  (void)wl_finish(1u << AK_UNIT_CMAC0);
  for (bin = 0; bin < N; bin++) {
    AK_BANK_WORD(WL_B_TABLE, T_TEMPLATE + bin) = AK_BANK_WORD(WL_B_FFT0, bin);
  }
}

static uint32_t fft_bank(uint32_t antenna);

/* ============================================================================
 * Per-antenna front: prefix removal, rotation and FFT
 * ============================================================================ */

/* Antennas 0 and 1 go to CMAC0, 2 and 3 to CMAC1. The FFT input of antenna
 * a sits at 256 (a & 1) of its cluster's bank, and the output lands there
 * because a 256-point transform has an even number of stages. */
static void front(uint32_t first, uint32_t freq, uint32_t phase)
{
  uint32_t antenna;

  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    uint32_t bank = (antenna < 2u) ? WL_B_FFT0 : WL_B_FFT1;
    wl_rotate(WL_RING(antenna), first, bank, N * (antenna & 1u), N, 1u, freq, phase);
  }
  ak_vwait(1u << AK_UNIT_CALU);

  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    uint32_t base = N * (antenna & 1u);
    uint32_t bank = (antenna < 2u) ? WL_B_FFT0 : WL_B_FFT1;
    uint32_t work = (antenna < 2u) ? WL_B_WORK0 : WL_B_WORK1;

    AK_SETDESC(0, wl_w0(base, 0u, N), AK_DESC_W1(base, base + N - 1u, bank, AK_AM_LINEAR, AK_DIR_READ));
    AK_SETDESC(1, wl_w0(base, AK_FFT_STEP(4u, 0u, 0u), N),
               AK_DESC_W1(base, base + N - 1u, work, AK_AM_FFT, AK_DIR_WRITE));
    AK_SETPARAM(0, CMAC_FFT_256_SCAN);
    if (antenna < 2u) {
      AK_ISSUE(AK_UNIT_CMAC0, CMAC_FFT, 0, 3);
    } else {
      AK_ISSUE(AK_UNIT_CMAC1, CMAC_FFT, 1, 3);
    }
  }
  ak_vwait((1u << AK_UNIT_CMAC0) | (1u << AK_UNIT_CMAC1));
}

static uint32_t fft_bank(uint32_t antenna)
{
  return (antenna < 2u) ? WL_B_FFT0 : WL_B_FFT1;
}

/* ============================================================================
 * Channel estimate and combining
 * ============================================================================ */

/* H of antenna a at 256 a of the channel bank: the sum of the two long
 * symbols' spectra times the known sign of each bin */
static void estimate(uint32_t long_first, uint32_t freq)
{
  uint32_t antenna;
  uint32_t half;

  for (half = 0; half < 2u; half++) {
    front(long_first + half * N, freq, freq * (half * N));
    for (antenna = 0; antenna < ANTENNAS; antenna++) {
      uint32_t base = N * (antenna & 1u);
      AK_SETDESC(0, wl_w0(base, 1u, N), wl_lin(fft_bank(antenna), AK_DIR_READ));
      AK_SETDESC(1, wl_w0(N * antenna, 1u, N), wl_lin(WL_B_CHAN, AK_DIR_READ));
      AK_SETDESC(2, wl_w0(N * antenna, 1u, N), wl_lin(WL_B_CHAN, AK_DIR_WRITE));
      if (half == 0u) {
        AK_ISSUE(AK_UNIT_CALU, CALU_COPY, 0, 5);
      } else {
        AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 0, 7);
      }
      ak_vwait(1u << AK_UNIT_CALU);
    }
  }
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    AK_SETDESC(0, wl_w0(N * antenna, 1u, N), wl_lin(WL_B_CHAN, AK_DIR_READ));
    AK_SETDESC(1, wl_w0(T_LONG_SIGN, 1u, N), wl_lin(WL_B_TABLE, AK_DIR_READ));
    AK_SETDESC(2, wl_w0(N * antenna, 1u, N), wl_lin(WL_B_CHAN, AK_DIR_WRITE));
    AK_SETPARAM(0, CMAC_SHIFT(15));
    AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 0, 7);
    ak_vwait(1u << AK_UNIT_CMAC0);
  }
}

/* Per-bin gain 1 / sum |H|^2 in Q14, into the combining bank at 768 */
static void combine_gain(void)
{
  uint32_t antenna;
  uint32_t bin;

  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    AK_SETDESC(0, wl_w0(N * antenna, 1u, N), wl_lin(WL_B_CHAN, AK_DIR_READ));
    AK_SETDESC(2, wl_w0(512u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_WRITE));
    AK_SETDESC(1, wl_w0(512u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_READ));
    if (antenna == 0u) {
      AK_ISSUE(AK_UNIT_CALU, CALU_MAG2, 0, 5);
    } else {
      AK_ISSUE(AK_UNIT_CALU, CALU_MAG2, 0, 7);
    }
    ak_vwait(1u << AK_UNIT_CALU);
  }
  for (bin = 0; bin < N; bin++) {
    int32_t power = (int16_t)(AK_BANK_WORD(WL_B_COMB, 512u + bin) & 0xFFFFu);
    int32_t gain = power > 0 ? (1 << 22) / power : 0;
    AK_BANK_WORD(WL_B_COMB, 768u + bin) = (uint32_t)(gain > 32767 ? 32767 : gain) & 0xFFFFu;
  }
}

/* Sum over antennas of conj(H) Y, scaled by the gain, pilot phase removed,
 * data bins gathered into the combining bank at 0 */
static void combine(void)
{
  uint32_t antenna;
  int32_t re = 0;
  int32_t im = 0;
  int32_t pilot_re;
  int32_t pilot_im;

  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    uint32_t base = N * (antenna & 1u);
    AK_SETDESC(0, wl_w0(base, 1u, N), wl_lin(fft_bank(antenna), AK_DIR_READ));
    AK_SETDESC(1, wl_w0(N * antenna, 1u, N), wl_lin(WL_B_CHAN, AK_DIR_READ));
    AK_SETDESC(2, wl_w0(base, 1u, N), wl_lin(fft_bank(antenna), AK_DIR_WRITE));
    AK_SETPARAM(0, CMAC_SHIFT(14) | CMAC_CONJ);
    if (antenna < 2u) {
      AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 0, 7);
    } else {
      AK_ISSUE(AK_UNIT_CMAC1, CMAC_VMUL, 1, 7);
    }
  }
  ak_vwait((1u << AK_UNIT_CMAC0) | (1u << AK_UNIT_CMAC1));

  AK_SETDESC(0, wl_w0(0u, 1u, N), wl_lin(WL_B_FFT0, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(N, 1u, N), wl_lin(WL_B_FFT0, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(256u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 0, 7);
  AK_SETDESC(0, wl_w0(0u, 1u, N), wl_lin(WL_B_FFT1, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(N, 1u, N), wl_lin(WL_B_FFT1, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(0u, 1u, N), wl_lin(WL_B_WORK1, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 1, 7);
  ak_vwait(1u << AK_UNIT_CALU);
  AK_SETDESC(0, wl_w0(256u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(0u, 1u, N), wl_lin(WL_B_WORK1, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(256u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 0, 7);
  ak_vwait(1u << AK_UNIT_CALU);

  AK_SETDESC(0, wl_w0(256u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(768u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(256u, 1u, N), wl_lin(WL_B_COMB, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_SHIFT(8));
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 0, 7);
  ak_vwait(1u << AK_UNIT_CMAC0);

  /* common phase from the pilots, which are all +1 */
  for (antenna = 0; antenna < PILOTS; antenna++) {
    uint32_t bin = AK_BANK_WORD(WL_B_TABLE, T_PILOT_IDX + antenna);
    uint32_t word = AK_BANK_WORD(WL_B_COMB, 256u + bin);
    re += (int16_t)(word & 0xFFFFu);
    im += (int16_t)(word >> 16);
  }
  pilot_re = re;
  pilot_im = im;

  /* gather the data bins through the index table, rotated back */
  AK_SETDESC(0, wl_w0(256u, T_DATA_IDX, DATA), AK_DESC_W1(0u, 1023u, WL_B_COMB, AK_AM_INDIRECT, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(0u, 1u, DATA), wl_lin(WL_B_COMB, AK_DIR_WRITE));
  AK_SETPARAM(0, 0u);
  AK_SETPARAM(1, (uint32_t)-wl_atan2(pilot_im, pilot_re));
  AK_ISSUE(AK_UNIT_CALU, CALU_ROTATE, 0, 5);
  ak_vwait(1u << AK_UNIT_CALU);
}

/* ============================================================================
 * Bits: demap, deinterleave and Viterbi
 * ============================================================================ */

static void demap(uint32_t bits_per, uint32_t llr_base)
{
  AK_SETDESC(0, wl_w0(0u, 1u, DATA), wl_lin(WL_B_COMB, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(llr_base, 1u, (DATA * bits_per + 3u) / 4u), wl_lin(WL_B_LLR, AK_DIR_WRITE));
  AK_SETPARAM(0, bits_per);
  AK_SETPARAM(1, 0x4000u);
  AK_ISSUE(AK_UNIT_CALU, CALU_DEMAP, 0, 5);

  AK_SETDESC(0, wl_w0(llr_base, 1u, (DATA * bits_per + 3u) / 4u), wl_lin(WL_B_LLR, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(512u, 1u, (DATA * bits_per + 3u) / 4u), wl_lin(WL_B_LLR, AK_DIR_WRITE));
  AK_SETPARAM(0, DATA * bits_per);
  AK_SETPARAM(1, 8u);
  AK_ISSUE(AK_UNIT_BIT, BIT_DEINT, 0, 3);
  ak_vwait((1u << AK_UNIT_CALU) | (1u << AK_UNIT_BIT));
}

static void decode(uint32_t llrs, uint32_t punct, uint32_t flags, uint32_t out_bit)
{
  AK_SETDESC(0, wl_w0(512u, 1u, (llrs + 3u) / 4u), wl_lin(WL_B_LLR, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(out_bit / 32u, 1u, 32u), wl_lin(WL_B_BITS, AK_DIR_WRITE));
  AK_SETPARAM(0, VIT_POLY_133_171);
  AK_SETPARAM(1, punct | (llrs << 8));
  AK_SETPARAM(2, flags | ((out_bit & 31u) << 8));
  AK_SETPARAM(3, 1008u); /* state area at word 1008 of the bits bank */
  AK_ISSUE(AK_UNIT_VIT, VIT_DECODE, 0, 3);
  ak_vwait(1u << AK_UNIT_VIT);
}

/* ============================================================================
 * Packet
 * ============================================================================ */

static void rearm_for(uint32_t last_sample)
{
  uint32_t wr = AK_CAP_WRIDX(WL_CHAN_OFDM) & 0xFFFFu;
  int32_t ahead = (int16_t)(last_sample - wr);
  int32_t cycles = ahead * (int32_t)CYCLES_PER_SAMPLE + (int32_t)SYMBOL_LATENCY;

  ak_rearm(cycles > 0 ? (uint32_t)cycles : 1u);
}

static void packet(void)
{
  uint32_t start;
  uint32_t trig;
  uint32_t antenna;
  uint32_t lag;
  int32_t re = 0;
  int32_t im = 0;
  int32_t coarse;
  uint32_t freq;
  uint32_t long_first;
  uint32_t header;
  uint32_t rate;
  uint32_t length;
  uint32_t symbols;
  uint32_t symbol;
  uint32_t first;
  uint32_t crc_ok;
  uint32_t index = packets++;

  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(start));
  trig = AK_CAP_TRIGIDX(WL_CHAN_OFDM) & 0xFFFFu;
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_DETECT, 0u, 0u, 0u, start);

  /* coarse offset over the short training, all antennas */
  (void)wl_ring_wait(WL_CHAN_OFDM, trig - COARSE_FROM, 192u, AK_EV_WMARK0);
  /* A job may not name one bank twice, so the delayed operand is a copy */
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    wl_rotate(WL_RING(antenna), trig - COARSE_FROM, fft_bank(antenna), N * (antenna & 1u), 160u, 1u, 0u, 0u);
  }
  ak_vwait(1u << AK_UNIT_CALU);
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    int32_t part_re;
    int32_t part_im;
    wl_dot(antenna < 2u ? AK_UNIT_CMAC0 : AK_UNIT_CMAC1, WL_RING(antenna), trig - COARSE_FROM + SHORT_PERIOD,
           fft_bank(antenna), N * (antenna & 1u), 160u, 1u, &part_re, &part_im);
    re += part_re;
    im += part_im;
  }
  coarse = wl_atan2(im, re);
  freq = (uint32_t)(-(coarse / (int32_t)SHORT_PERIOD));

  /* long training timing: correlation with the template, then the peak */
  (void)wl_ring_wait(WL_CHAN_OFDM, trig + SEARCH_FROM, SEARCH + TEMPLATE, AK_EV_WMARK0);
  wl_rotate(WL_RING(0), trig + SEARCH_FROM, WL_B_WORK0, 0u, SEARCH + TEMPLATE, 1u, freq, 0u);
  ak_vwait(1u << AK_UNIT_CALU);
  AK_SETDESC(0, wl_w0(0u, 1u, TEMPLATE), wl_lin(WL_B_WORK0, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(T_TEMPLATE, 1u, TEMPLATE), wl_lin(WL_B_TABLE, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(512u, 1u, SEARCH), wl_lin(WL_B_WORK0, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_SHIFT(10) | CMAC_CONJ);
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_CORR, 0, 7);
  ak_vwait(1u << AK_UNIT_CMAC0);
  AK_SETDESC(0, wl_w0(512u, 1u, SEARCH), wl_lin(WL_B_WORK0, AK_DIR_READ));
  AK_ISSUE(AK_UNIT_CALU, CALU_MAXIDX, 0, 1);
  ak_vwait(1u << AK_UNIT_CALU);
  lag = (uint32_t)wl_res1() & 0x3FFu;
  long_first = trig + SEARCH_FROM + lag - BACKOFF;
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_SYNC, 0u, 0u, 0u, start);

  /* fine offset between the two long symbols of antenna 0, after the coarse one */
  (void)wl_ring_wait(WL_CHAN_OFDM, long_first, 2u * N, AK_EV_WMARK0);
  wl_rotate(WL_RING(0), long_first, WL_B_WORK0, 0u, N, 1u, freq, 0u);
  wl_rotate(WL_RING(0), long_first + N, WL_B_WORK1, 0u, N, 1u, freq, freq * N);
  ak_vwait(1u << AK_UNIT_CALU);
  wl_dot(AK_UNIT_CMAC0, WL_B_WORK1, 0u, WL_B_WORK0, 0u, N, 0u, &re, &im);
  freq += (uint32_t)(-(wl_atan2(im, re) / (int32_t)N));

  estimate(long_first, freq);
  combine_gain();

  /* header symbol: BPSK, rate 1/2, 100 bits */
  first = long_first + 2u * N + CP;
  rearm_for(first + N);
  (void)wl_ring_wait(WL_CHAN_OFDM, first, N, AK_EV_WMARK0);
  front(first, freq, freq * (first - long_first));
  combine();
  demap(1u, 0u);
  decode(DATA, VIT_PUNCT_12, VIT_FIRST | VIT_LAST | VIT_TERMINATED, 0u);
  wl_crc(WL_B_BITS, 0u, 32u, CRC_16, 16u);
  ak_vwait(1u << AK_UNIT_BIT);
  crc_ok = (uint32_t)wl_res0() == 0u;
  header = AK_BANK_WORD(WL_B_BITS, 0);
  rate = header & 0xFu;
  length = (header >> 4) & 0xFFFu;
  if (!crc_ok || rate > 6u || length == 0u) {
    /* A header that fails its check is a false detect: the group is
     * aborted, its banks go home and the channel is re-armed. */
    wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_REJECT, rate, length, 0u, start);
    ak_abort(WL_GROUP_OFDM);
  }
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_HEADER, rate, length, 0u, start);

  /* data symbols */
  symbols = (16u + 8u * length + 32u + 6u + rate_dbps[rate] - 1u) / rate_dbps[rate];
  for (symbol = 1; symbol <= symbols; symbol++) {
    uint32_t flags = (symbol == 1u ? VIT_FIRST : 0u) | (symbol == symbols ? VIT_LAST : 0u);

    first += SYMBOL;
    rearm_for(first + N);
    (void)wl_ring_wait(WL_CHAN_OFDM, first, N, AK_EV_WMARK0);
    front(first, freq, freq * (first - long_first));
    combine();
    demap(rate_bits[rate], 0u);
    decode(DATA * rate_bits[rate], rate_punct[rate], flags, (symbol - 1u) * rate_dbps[rate]);
  }
  AK_CAP_REL(WL_CHAN_OFDM) = (first + N) & 0xFFFFu;

  /* descramble with seed recovery, CRC-32, pack, DMA */
  AK_SETDESC(0, wl_w0(0u, 1u, (symbols * rate_dbps[rate] + 31u) / 32u), wl_lin(WL_B_BITS, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(0u, 1u, (symbols * rate_dbps[rate] + 31u) / 32u), wl_lin(WL_B_BITS, AK_DIR_WRITE));
  AK_SETPARAM(0, 0x91u);            /* x^7 + x^4 + 1 */
  AK_SETPARAM(1, 7u | (1u << 8));   /* recover the seed from the first seven bits */
  AK_ISSUE(AK_UNIT_BIT, BIT_DESCRAMBLE, 0, 3);
  ak_vwait(1u << AK_UNIT_BIT);
  AK_SETDESC(0, wl_w0(0u, 1u, (16u + 8u * length + 32u + 31u) / 32u), wl_lin(WL_B_BITS, AK_DIR_READ));
  AK_SETPARAM(0, CRC_32);
  AK_SETPARAM(1, 32u | ((8u * length + 32u) << 8) | (16u << 24));
  AK_ISSUE(AK_UNIT_BIT, BIT_CRC, 0, 1);
  ak_vwait(1u << AK_UNIT_BIT);
  crc_ok = (uint32_t)wl_res0() == 0u;
  if (crc_ok) {
    wl_dma_out(WL_B_BITS, 0u, 2u + length, WL_SYS_OFDM + WL_SYS_SLOT * (index % WL_RECORD_MAX));
    ak_vwait(1u << AK_UNIT_DMA);
  }
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_DONE, rate, length, crc_ok, start);
}

/* ============================================================================
 * Task
 * ============================================================================ */

void wl_ofdm_task(void)
{
  uint32_t bank;

  for (bank = WL_B_FFT0; bank <= WL_B_TABLE; bank++) {
    ak_claim(bank);
  }
  build_tables();

  /* The channel is configured on the first start only, because an abort
   * restart finds it re-armed by the abort itself. */
  if ((AK_CAP_STAT(WL_CHAN_OFDM) & 7u) == 0u) {
    AK_CAP_CFG(WL_CHAN_OFDM) = 0xFu | (WL_GROUP_OFDM << 8);
    AK_CAP_BANKS(WL_CHAN_OFDM) = 0x3210u;
    AK_CAP_PRE(WL_CHAN_OFDM) = 96u;
    AK_CAP_WMARK(WL_CHAN_OFDM) = 0u;
    /* Port 0, delay 32 and window 32 (field value 0 for both). The power
     * gate is off (GATE 0) because the noise floor is not frozen during a
     * packet and would block the next back-to-back preamble; noise that
     * passes the thresholds is a false detect that the header check
     * rejects. */
    AK_REG(AK_CAP_BASE(WL_CHAN_OFDM) + 0x30u) = 0u | (1u << 4) | (8u << 24);
    AK_REG(AK_CAP_BASE(WL_CHAN_OFDM) + 0x34u) = 140u | (110u << 8) | (0u << 16) | (24u << 24);
    AK_CAP_CTRL(WL_CHAN_OFDM) = 1u;
  }

  for (;;) {
    (void)ak_wait(AK_EV_DETECT0);
    packet();
    /* History kept before the trigger is PRE samples, so the group's
     * release puts the ring back in overwrite with the held trigger, if
     * any, applied at once. */
    wl_ring_give_back(WL_RING(0), ANTENNAS);
    ak_done();
  }
}
