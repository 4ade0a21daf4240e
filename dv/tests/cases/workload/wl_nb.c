/* =============================================================================
 * wl_nb.c : narrowband burst receive program
 * ============================================================================= */

#include <stdint.h>

#include "wl_fw.h"

#define SPS              2u
#define PATTERN          8u
#define PREAMBLE         (PATTERN * 8u * SPS)   /* samples */
#define SYNC_BITS        32u
#define SYNC_WORD        0x6B2E91D3u
#define HEADER_SYMBOLS   44u
#define PRE              48u
#define SEARCH           192u
#define CYCLES_PER_SAMPLE 180u
/* A burst must be done within this many cycles of its last sample */
#define BURST_LATENCY    20000u

/* Work bank layout */
#define S_ROT            0u      /* rotated samples */
#define S_CORR           512u    /* sync correlation */
#define S_SYM            640u    /* symbol sums */
#define B_TEMPLATE       0u      /* bits bank: sync template, 64 words */
#define B_LLR            128u
#define B_BITS           512u

static uint32_t bursts __attribute__((section(".data"))) = 0;

static void build_template(void)
{
  uint32_t bit;

  for (bit = 0; bit < SYNC_BITS; bit++) {
    uint32_t value = ((SYNC_WORD >> bit) & 1u) ? 0x0000C000u : 0x00004000u;
    AK_BANK_WORD(WL_B_NB_BITS, B_TEMPLATE + SPS * bit) = value;
    AK_BANK_WORD(WL_B_NB_BITS, B_TEMPLATE + SPS * bit + 1u) = value;
  }
}

/* Symbol sums of two samples each: even samples plus odd samples */
static void symbols(uint32_t first, uint32_t count, uint32_t freq, uint32_t phase, uint32_t out)
{
  wl_rotate(WL_RING_NB, first, WL_B_NB_SYM, S_ROT, SPS * count, 1u, freq, phase);
  ak_vwait(1u << AK_UNIT_CALU);
  AK_SETDESC(0, wl_w0(S_ROT, SPS, count), AK_DESC_W1(0u, 1023u, WL_B_NB_SYM, AK_AM_STRIDED, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(S_ROT + 1u, SPS, count), AK_DESC_W1(0u, 1023u, WL_B_NB_SYM, AK_AM_STRIDED, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(out, 1u, count), wl_lin(WL_B_NB_SYM, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 0, 7);
  ak_vwait(1u << AK_UNIT_CALU);
}

static uint32_t decode(uint32_t count, uint32_t bits_per, uint32_t info_bits)
{
  AK_SETDESC(0, wl_w0(S_SYM, 1u, count), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(B_LLR, 1u, (count * bits_per + 3u) / 4u), wl_lin(WL_B_NB_BITS, AK_DIR_WRITE));
  AK_SETPARAM(0, bits_per);
  AK_SETPARAM(1, 0x4000u);
  AK_ISSUE(AK_UNIT_CALU, CALU_DEMAP, 0, 5);
  ak_vwait(1u << AK_UNIT_CALU);

  AK_SETDESC(0, wl_w0(B_LLR, 1u, (2u * info_bits + 3u) / 4u), wl_lin(WL_B_NB_BITS, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(B_BITS, 1u, (info_bits + 31u) / 32u), wl_lin(WL_B_NB_BITS, AK_DIR_WRITE));
  AK_SETPARAM(0, VIT_POLY_133_171);
  AK_SETPARAM(1, VIT_PUNCT_12 | ((2u * info_bits) << 8));
  AK_SETPARAM(2, VIT_FIRST | VIT_LAST | VIT_TERMINATED);
  AK_SETPARAM(3, 1008u);
  AK_ISSUE(AK_UNIT_VIT, VIT_DECODE, 0, 3);
  ak_vwait(1u << AK_UNIT_VIT);

  wl_crc(WL_B_NB_BITS, B_BITS, info_bits - 6u, bits_per == 1u ? CRC_8 : CRC_16, bits_per == 1u ? 8u : 16u);
  ak_vwait(1u << AK_UNIT_BIT);
  return (uint32_t)wl_res0() == 0u;
}

static void rearm_for(uint32_t last_sample)
{
  uint32_t wr = AK_CAP_WRIDX(WL_CHAN_NB) & 0xFFFFu;
  int32_t ahead = (int16_t)(last_sample - wr);
  int32_t cycles = ahead * (int32_t)CYCLES_PER_SAMPLE + (int32_t)BURST_LATENCY;

  ak_rearm(cycles > 0 ? (uint32_t)cycles : 1u);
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
  uint32_t sync;
  uint32_t phase;
  uint32_t length;
  uint32_t crc_ok;
  uint32_t index = bursts++;

  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(start));
  trig = AK_CAP_TRIGIDX(WL_CHAN_NB) & 0xFFFFu;
  from = trig - PRE;
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_DETECT, 0u, 0u, 0u, start);

  /* offset from the preamble period */
  (void)wl_ring_wait(WL_CHAN_NB, from, 96u, AK_EV_WMARK1);
  wl_rotate(WL_RING_NB, from, WL_B_NB_SYM, S_ROT, 80u, 1u, 0u, 0u);
  ak_vwait(1u << AK_UNIT_CALU);
  wl_dot(AK_UNIT_CMAC1, WL_RING_NB, from + PATTERN * SPS, WL_B_NB_SYM, S_ROT, 80u, 1u, &re, &im);
  freq = (uint32_t)(-(wl_atan2(im, re) / (int32_t)(PATTERN * SPS)));

  /* sync word: correlation peak gives timing and phase */
  (void)wl_ring_wait(WL_CHAN_NB, from, SEARCH + 2u * SYNC_BITS, AK_EV_WMARK1);
  wl_rotate(WL_RING_NB, from, WL_B_NB_SYM, S_ROT, SEARCH + 2u * SYNC_BITS, 1u, freq, 0u);
  ak_vwait(1u << AK_UNIT_CALU);
  AK_SETDESC(0, wl_w0(S_ROT, 1u, 2u * SYNC_BITS), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(B_TEMPLATE, 1u, 2u * SYNC_BITS), wl_lin(WL_B_NB_BITS, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(S_CORR, 1u, SEARCH / 2u), wl_lin(WL_B_NB_SYM, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_SHIFT(12));
  AK_ISSUE(AK_UNIT_CMAC1, CMAC_CORR, 0, 7);
  ak_vwait(1u << AK_UNIT_CMAC1);
  AK_SETDESC(0, wl_w0(S_CORR, 1u, SEARCH / 2u), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(S_CORR, 1u, SEARCH / 2u), wl_lin(WL_B_NB_SYM, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_MAG2, 0, 5);
  ak_vwait(1u << AK_UNIT_CALU);
  AK_SETDESC(0, wl_w0(S_CORR, 1u, SEARCH / 2u), wl_lin(WL_B_NB_SYM, AK_DIR_READ));
  AK_ISSUE(AK_UNIT_CALU, CALU_MAXIDX, 0, 1);
  ak_vwait(1u << AK_UNIT_CALU);
  lag = (uint32_t)wl_res1() & 0x3FFu;
  sync = from + lag;
  wl_dot(AK_UNIT_CMAC1, WL_B_NB_SYM, S_ROT + lag, WL_B_NB_BITS, B_TEMPLATE, 2u * SYNC_BITS, 0u, &re, &im);
  phase = (uint32_t)(-wl_atan2(im, re)) - freq * lag;
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_SYNC, 0u, 0u, 0u, start);

  /* header */
  rearm_for(sync + 2u * SYNC_BITS + SPS * HEADER_SYMBOLS);
  (void)wl_ring_wait(WL_CHAN_NB, sync + 2u * SYNC_BITS, SPS * HEADER_SYMBOLS, AK_EV_WMARK1);
  symbols(sync + 2u * SYNC_BITS, HEADER_SYMBOLS, freq, phase + freq * (2u * SYNC_BITS + lag), S_SYM);
  crc_ok = decode(HEADER_SYMBOLS, 1u, HEADER_SYMBOLS / 2u);
  length = AK_BANK_WORD(WL_B_NB_BITS, B_BITS) & 0xFFu;
  if (!crc_ok || length == 0u) {
    wl_record(WL_CHAN_NB, index, trig, WL_STAGE_REJECT, 0u, length, 0u, start);
    ak_abort(WL_GROUP_NB);
  }
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_HEADER, 0u, length, 0u, start);

  /* payload: QPSK, rate 1/2, one symbol a bit */
  {
    uint32_t info = 8u * length + 16u + 6u;
    uint32_t first = sync + 2u * SYNC_BITS + SPS * HEADER_SYMBOLS;

    rearm_for(first + SPS * info);
    (void)wl_ring_wait(WL_CHAN_NB, first, SPS * info, AK_EV_WMARK1);
    symbols(first, info, freq, phase + freq * (first - from), S_SYM);
    crc_ok = decode(info, 2u, info);
    AK_CAP_REL(WL_CHAN_NB) = (first + SPS * info) & 0xFFFFu;
  }
  if (crc_ok) {
    wl_dma_out(WL_B_NB_BITS, B_BITS, length, WL_SYS_NB + WL_SYS_SLOT * (index % WL_RECORD_MAX));
    ak_vwait(1u << AK_UNIT_DMA);
  }
  wl_record(WL_CHAN_NB, index, trig, WL_STAGE_DONE, 0u, length, crc_ok, start);
}

void wl_nb_task(void)
{
  ak_claim(WL_B_NB_SYM);
  ak_claim(WL_B_NB_BITS);
  build_template();

  if ((AK_CAP_STAT(WL_CHAN_NB) & 7u) == 0u) {
    AK_CAP_CFG(WL_CHAN_NB) = (1u << 4) | (WL_GROUP_NB << 8);
    AK_CAP_BANKS(WL_CHAN_NB) = WL_RING_NB << 16;
    AK_CAP_PRE(WL_CHAN_NB) = PRE;
    AK_CAP_WMARK(WL_CHAN_NB) = 0u;
    /* Port 4, delay 16, window 32, no power gate (as for OFDM) */
    AK_REG(AK_CAP_BASE(WL_CHAN_NB) + 0x30u) = 4u | (1u << 4) | (16u << 8) | (8u << 24);
    AK_REG(AK_CAP_BASE(WL_CHAN_NB) + 0x34u) = 150u | (120u << 8) | (0u << 16) | (12u << 24);
    AK_CAP_CTRL(WL_CHAN_NB) = 1u;
  }

  for (;;) {
    (void)ak_wait(AK_EV_DETECT1);
    burst();
    ak_release(WL_RING_NB);
    ak_done();
  }
}
