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
#define HEADER_STEPS 38u
/* The first long symbol is transformed at this offset from the trigger
 * index. The trigger lands 30 to 90 samples into the short training with
 * the detector settings below (fires measured on 30 seeds), so
 * the window starts within 50 samples of the long symbol, inside the part
 * where the training repeats, and the timing error is measured from the
 * phase slope of the estimate. */
#define LONG_GUESS   270u
#define COHERENT_MIN 1024u
#define COARSE_FROM  64u     /* before the trigger index, inside the history */
#define COARSE_COUNT 160u
/* A short training turns by at most 0.032 turn a period at the largest
 * carrier offset; a periodic signal that turns by more is no short training */
#define SHORT_TURN   (1 << 28)
#define RETRIES      3u
#define PROBE_COUNT  64u
#define PROBE_STEP   64u
/* A window found by the search lies in the first 64 samples of the short
 * training, so a trigger index this far on puts the coarse window inside it
 * and the long training's guess within its tolerance */
#define SEARCH_TRIG  64u
#define SEARCH_SPAN  640u
#define CAP_HELD     (1u << 4)
#define CAP_FROM     (1u << 1)
#define NOT_FOUND    0xFFFFFFFFu
#define PRE          96u
#define CYCLES_PER_SAMPLE 9u
/* Each symbol must be demapped two symbol times after its last sample
 * arrives, and the packet delivered three symbol times after its last one */
/* A diagnostic build stretches the deadlines to see the rest of the chain
 * run when the first deadline cannot be met */
#ifndef WL_LATENCY_SCALE
#define WL_LATENCY_SCALE  1u
#endif
#define SYMBOL_LATENCY    (2u * SYMBOL * CYCLES_PER_SAMPLE * WL_LATENCY_SCALE)
#define PACKET_LATENCY    (3u * SYMBOL * CYCLES_PER_SAMPLE * WL_LATENCY_SCALE)

/* Bank layout */
#define T_SIGN       0u      /* TABLE: long training value per bin, Q14 */
#define T_PILOT_IDX  256u    /* TABLE: pilot bins, offsets from T_FULL */
#define T_DATA_IDX   264u    /* TABLE: data bins, offsets from T_FULL */
#define T_PAIR       512u    /* TABLE: product of the training values of bins k and k + 1, Q14 */
#define BITS_WORDS   448u    /* longest packet's decoded bits, in words */
#define MAX_LENGTH   1600u   /* largest length of the framing, bytes */
#define T_FULL       768u    /* TABLE: reciprocal gain per bin, then each symbol's bins */
#define W_RECIP      512u    /* WORK0: reciprocal table, kept across packets */
#define C_INDEX      0u      /* CHAN: reciprocal index per bin, once a packet */
#define C_RECIP      512u    /* CHAN: copy of the reciprocal table, once a packet */
#define P_SUM        512u    /* WORK1: sum over antennas of |Y|^2 */
#define L_PAIR       704u    /* LLR: copy of the pair table for the second cluster */
#define L_ONE        1016u   /* LLR: four words of one */
#define L_SCALE      1020u   /* LLR: four words of the index scale */
#define C_DEINT      512u    /* COMB: deinterleaved LLRs of data symbols */
#define C_HEADER     0u      /* COMB: deinterleaved LLRs of the header */
#define C_PLAIN      64u     /* COMB: descrambled bits, payload from the next word */
#define L_BUFFER     320u    /* LLR: two symbol buffers, 320 words apart */
#define L_HEADER     2u      /* LLR: buffer of the header's LLRs */
#define K_OUT        0u      /* BACK: lowest word a decode may write */
#define OUT_WORDS    64u     /* BACK: words a decode may write, 29 used */
#define K_HEADER     192u    /* BACK: decoded bits of the header */
#define K_STATE      256u    /* BACK: decoder state area */
#define STATE_WORDS  236u    /* state area of a chained job (ak_vit section 3.4) */
#define K_BITS       512u    /* BACK: decoded bits of the packet */

/* The longest packet, rounded up to a whole symbol of the widest rate, fits
 * the bit arrays of BACK and COMB */
_Static_assert(32u + 8u * MAX_LENGTH + 32u + 6u + 899u <= 32u * BITS_WORDS, "longest packet's bits");
_Static_assert(C_PLAIN + BITS_WORDS <= C_DEINT && K_BITS + BITS_WORDS <= 1024u, "bit arrays");

/* A header decoded while the previous packet's chain is saved between two
 * jobs must not touch the saved state */
_Static_assert(K_HEADER + 2u <= K_STATE && K_STATE + STATE_WORDS <= K_BITS, "decoder state area");

/* Right shifts of the fixed-point chain */
#define SHIFT_CHAN   14u
#define SHIFT_GAIN   13u
#define SHIFT_COMB   14u
#define SHIFT_NORM   11u
#define RANGE_MAX    11u
#define SHIFT_SLOPE  21u
#define GAIN_ONE     24u

static const uint8_t  rate_bits[7]  = {1, 2, 2, 4, 4, 6, 6};
static const uint8_t  rate_mod[7]   = {CALU_MOD_BPSK, CALU_MOD_QPSK, CALU_MOD_QPSK, CALU_MOD_QAM16,
                                       CALU_MOD_QAM16, CALU_MOD_QAM64, CALU_MOD_QAM64};
static const uint32_t rate_punct[7] = {VIT_PUNCT_12, VIT_PUNCT_12, VIT_PUNCT_34, VIT_PUNCT_12,
                                       VIT_PUNCT_34, VIT_PUNCT_23, VIT_PUNCT_34};
static const uint16_t rate_dbps[7]  = {100, 200, 300, 400, 600, 800, 900};
/* 1 / RMS of the constellation's odd levels, Q15, by bits a subcarrier */
static const uint16_t level_scale[7] = {32767, 32767, 23170, 0, 10362, 0, 5056};
static const uint16_t pilot_bin[PILOTS] = {13, 39, 65, 91, 165, 191, 217, 243};

static uint32_t packets __attribute__((section(".data"))) = 0;

/* Ring index just past the last packet received, and whether there is one */
static uint32_t last_end __attribute__((section(".data"))) = 0;
static uint32_t have_last __attribute__((section(".data"))) = 0;

/* Reciprocal gains are gathered per bin from a table of 512 entries. The
 * index of a bin is rnd(511 s / 2^15) for its power sum s (a multiply job),
 * so entry i stands for s = 2^15 i / 511 and holds
 * 2^GAIN_ONE / s = 2^(GAIN_ONE - 15) * 511 / i, clamped to 16 bits. The
 * compiler fills it, because the divides at start-up would take about
 * 17,000 cycles of the iterative divider. */
#define RECIPROCALS  512u
#define INDEX_SCALE  511u
#define RECIP(i)     ((i) == 0u || (1u << (GAIN_ONE - 15u)) * INDEX_SCALE / (i) > 32767u ? 32767u \
                      : ((1u << (GAIN_ONE - 15u)) * INDEX_SCALE * 2u + (i)) / (2u * (i)))
#define RECIP4(i)    RECIP(i), RECIP((i) + 1u), RECIP((i) + 2u), RECIP((i) + 3u)
#define RECIP16(i)   RECIP4(i), RECIP4((i) + 4u), RECIP4((i) + 8u), RECIP4((i) + 12u)
#define RECIP64(i)   RECIP16(i), RECIP16((i) + 16u), RECIP16((i) + 32u), RECIP16((i) + 48u)
#define RECIP256(i)  RECIP64(i), RECIP64((i) + 64u), RECIP64((i) + 128u), RECIP64((i) + 192u)
static const uint16_t reciprocal[RECIPROCALS] = {RECIP256(0u), RECIP256(256u)};
static uint32_t tables_ready __attribute__((section(".data"))) = 0;

/* Exponents: antenna 0 of the first long symbol, the largest long one, and
 * those of the transforms last waited for */
static int32_t exp_ref;
static int32_t exp_long;
static int32_t exp_fft[ANTENNAS];

/* Shared by the two contexts of the group. The front counts symbols
 * demapped, the back symbols decoded; each posts SW to the other after a
 * change, and each re-reads the counts after every wake. */
static volatile uint32_t produced;
static volatile uint32_t consumed;
static volatile uint32_t packet_rate;
static volatile uint32_t packet_symbols;
static volatile uint32_t back_busy;
static volatile uint32_t front_idle;
static volatile uint32_t packet_index;
static volatile uint32_t packet_trig;
static volatile uint32_t packet_start;
static volatile uint32_t packet_length;

/* Deadline armed last by the front and its kind, and each packet's end
 * deadline for the back */
static uint32_t armed_deadline __attribute__((section(".data"))) = 0;
static uint32_t armed_kind __attribute__((section(".data"))) = WL_KINDS;
static volatile uint32_t end_deadline[4];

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

/* Long training signs from the x^7 + x^4 + 1 sequence with seed 0x2B and
 * the data-bin index table */
static void build_tables(void)
{
  uint32_t state = 0x2Bu;
  uint32_t used;
  uint32_t data = 0;
  uint32_t bin;

  /* The table bank keeps its contents through an abort, which only returns
   * it to the free pool, and no other group claims it; so an abort restart
   * does not rebuild it. */
  if (tables_ready) {
    return;
  }
  tables_ready = 1u;

  for (bin = 0; bin < N; bin++) {
    AK_BANK_WORD(WL_B_TABLE, T_SIGN + bin) = 0;
  }
  for (used = 0; used < USED; used++) {
    uint32_t bit = ((state >> 6) ^ (state >> 3)) & 1u;
    int carrier = carrier_of(used);

    state = ((state << 1) | bit) & 0x7Fu;
    bin = (uint32_t)carrier & (N - 1u);
    AK_BANK_WORD(WL_B_TABLE, T_SIGN + bin) = bit ? 0x0000C000u : 0x00004000u;
    if (!is_pilot(carrier)) {
      AK_BANK_WORD(WL_B_TABLE, T_DATA_IDX + data) = bin;
      data++;
    }
  }

  /* products of neighbouring training values, in the table bank and again
   * in the LLR bank, so that the two clusters read different banks */
  for (bin = 0; bin < N; bin++) {
    int32_t here = (int16_t)AK_BANK_WORD(WL_B_TABLE, T_SIGN + bin);
    int32_t next = (int16_t)AK_BANK_WORD(WL_B_TABLE, T_SIGN + ((bin + 1u) & (N - 1u)));
    uint32_t pair = (uint32_t)((here * next) >> 14) & 0xFFFFu;

    AK_BANK_WORD(WL_B_TABLE, T_PAIR + bin) = pair;
    AK_BANK_WORD(WL_B_LLR, L_PAIR + bin) = pair;
  }

  /* reciprocal table and the index scale */
  for (bin = 0; bin < RECIPROCALS; bin++) {
    AK_BANK_WORD(WL_B_WORK0, W_RECIP + bin) = reciprocal[bin];
  }
  for (bin = 0; bin < 4u; bin++) {
    AK_BANK_WORD(WL_B_LLR, L_SCALE + bin) = INDEX_SCALE;
    AK_BANK_WORD(WL_B_LLR, L_ONE + bin) = 1u;
  }
  for (bin = 0; bin < PILOTS; bin++) {
    AK_BANK_WORD(WL_B_TABLE, T_PILOT_IDX + bin) = pilot_bin[bin];
  }
}

/* ============================================================================
 * Job helpers
 * ============================================================================ */

static uint32_t fft_bank(uint32_t antenna)
{
  return (antenna < 2u) ? WL_B_FFT0 : WL_B_FFT1;
}

static uint32_t work_bank(uint32_t antenna)
{
  return (antenna < 2u) ? WL_B_WORK0 : WL_B_WORK1;
}

static uint32_t cluster(uint32_t antenna)
{
  return (antenna < 2u) ? AK_UNIT_CMAC0 : AK_UNIT_CMAC1;
}

static uint32_t clamp_shift(int32_t shift)
{
  return shift < 0 ? 0u : (shift > 31 ? 31u : (uint32_t)shift);
}

static void vmul(uint32_t unit, uint32_t a_bank, uint32_t a_base, uint32_t b_bank, uint32_t b_base,
                 uint32_t d_bank, uint32_t d_base, uint32_t param)
{
  AK_SETDESC(0, wl_w0(a_base, 0u, N), wl_lin(a_bank, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(b_base, 0u, N), wl_lin(b_bank, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(d_base, 0u, N), wl_lin(d_bank, AK_DIR_WRITE));
  AK_SETPARAM(0, param);
  if (unit == AK_UNIT_CMAC0) {
    AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 1, 7);
  } else {
    AK_ISSUE(AK_UNIT_CMAC1, CMAC_VMUL, 1, 7);
  }
}

/* ADD to slot 1, or to slot 0 when its completion is polled */
static void add(uint32_t a_bank, uint32_t a_base, uint32_t b_bank, uint32_t b_base, uint32_t d_bank,
                uint32_t d_base, uint32_t slot0)
{
  AK_SETDESC(0, wl_w0(a_base, 0u, N), wl_lin(a_bank, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(b_base, 0u, N), wl_lin(b_bank, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(d_base, 0u, N), wl_lin(d_bank, AK_DIR_WRITE));
  if (slot0) {
    AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 0, 7);
  } else {
    AK_ISSUE(AK_UNIT_CALU, CALU_ADD, 1, 7);
  }
}

/* ============================================================================
 * Per-antenna front: prefix removal, rotation and FFT
 * ============================================================================ */

/* Antennas 0 and 1 go to CMAC0, 2 and 3 to CMAC1. The FFT input of antenna
 * a sits at 256 (a & 1) of its cluster's bank, and the output lands there
 * because a 256-point transform has an even number of stages. Each FFT
 * waits for its rotation through the bank's tickets, so nothing here waits.
 * Antennas 0 and 2 go first, because the rotation of antenna 1 (3) waits
 * for the FFT of antenna 0 (2) on the same banks. A rotation reports to
 * its FFT's slot, which the FFT then overwrites. */
static void front_issue(uint32_t first, uint32_t freq, uint32_t phase)
{
  static const uint8_t order[ANTENNAS] = {0, 2, 1, 3};
  uint32_t k;

  for (k = 0; k < ANTENNAS; k++) {
    uint32_t antenna = order[k];
    uint32_t base = N * (antenna & 1u);

    wl_rot_ring(WL_RING(antenna), first, 1u, fft_bank(antenna), base, N, freq, phase, antenna);
    /* No headroom pass: the rotated samples may use all 16 bits, so the
     * first stage assumes none (h_in 0), and A is issued in the form of
     * stage 0 (ak_cmac unit document, 5.2). */
    AK_SETDESC(0, wl_w0(base, AK_FFT_STEP(4u, 0u, 1u), N),
               AK_DESC_W1(base, base + N - 1u, fft_bank(antenna), AK_AM_FFT, AK_DIR_READ));
    AK_SETDESC(1, wl_w0(base, AK_FFT_STEP(4u, 0u, 0u), N),
               AK_DESC_W1(base, base + N - 1u, work_bank(antenna), AK_AM_FFT, AK_DIR_WRITE));
    AK_SETPARAM(0, CMAC_FFT_256);
    switch (antenna) {
      case 0: AK_ISSUE(AK_UNIT_CMAC0, CMAC_FFT, 0, 3); break;
      case 1: AK_ISSUE(AK_UNIT_CMAC0, CMAC_FFT, 1, 3); break;
      case 2: AK_ISSUE(AK_UNIT_CMAC1, CMAC_FFT, 2, 3); break;
      default: AK_ISSUE(AK_UNIT_CMAC1, CMAC_FFT, 3, 3); break;
    }
  }
}

static void front_wait(void)
{
  ak_vwait((1u << AK_UNIT_CMAC0) | (1u << AK_UNIT_CMAC1));
  exp_fft[0] = WL_RES(0, 0);
  exp_fft[1] = WL_RES(1, 0);
  exp_fft[2] = WL_RES(2, 0);
  exp_fft[3] = WL_RES(3, 0);
}

/* ============================================================================
 * Channel estimate
 * ============================================================================ */

/* Timing slope of the first long symbol. With P(k) the product of the
 * training values of bins k and k + 1, the sum over k of Y(k + 1) times
 * conj(Y(k) P(k)) is the sum of H(k + 1) conj(H(k)). Each cluster takes its
 * two antennas in one job of 512 bins; the bin between them is DC, whose
 * training value is 0. The results go to slots 0 and 2. */
static void slope_issue(void)
{
  AK_SETDESC(0, wl_w0(0u, 0u, 2u * N), wl_lin(WL_B_FFT0, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(T_PAIR, 1u, 2u * N), AK_DESC_W1(T_PAIR, T_PAIR + N - 1u, WL_B_TABLE, AK_AM_CIRC, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(0u, 0u, 2u * N), wl_lin(WL_B_WORK0, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_SHIFT(14));
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 1, 7);

  AK_SETDESC(0, wl_w0(0u, 0u, 2u * N), wl_lin(WL_B_FFT1, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(L_PAIR, 1u, 2u * N), AK_DESC_W1(L_PAIR, L_PAIR + N - 1u, WL_B_LLR, AK_AM_CIRC, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(0u, 0u, 2u * N), wl_lin(WL_B_WORK1, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CMAC1, CMAC_VMUL, 1, 7);

  AK_SETDESC(0, wl_w0(1u, 0u, 2u * N - 1u), wl_lin(WL_B_FFT0, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(0u, 0u, 2u * N - 1u), wl_lin(WL_B_WORK0, AK_DIR_READ));
  AK_SETPARAM(0, CMAC_SHIFT(SHIFT_SLOPE) | CMAC_CONJ);
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_DOT, 0, 3);

  AK_SETDESC(0, wl_w0(1u, 0u, 2u * N - 1u), wl_lin(WL_B_FFT1, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(0u, 0u, 2u * N - 1u), wl_lin(WL_B_WORK1, AK_DIR_READ));
  AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 2, 3);
}

/* Sum over antennas of |Y|^2 of the first long symbol into WORK1 at P_SUM,
 * each antenna at the exponent of antenna 0. Each add names three banks,
 * so the squares go to banks that the slope jobs leave alone or have read. */
static void power_issue(void)
{
  static const uint8_t order[ANTENNAS] = {0, 2, 1, 3};
  static const uint8_t square_bank[ANTENNAS] = {WL_B_CHAN, WL_B_TABLE, WL_B_CHAN, WL_B_FFT0};
  static const uint16_t square_base[ANTENNAS] = {0u, T_FULL, N, 2u * N};
  uint32_t k;

  for (k = 0; k < ANTENNAS; k++) {
    uint32_t antenna = order[k];

    AK_SETDESC(0, wl_w0(N * (antenna & 1u), 0u, N), wl_lin(fft_bank(antenna), AK_DIR_READ));
    AK_SETDESC(2, wl_w0(square_base[antenna], 0u, N), wl_lin(square_bank[antenna], AK_DIR_WRITE));
    AK_SETPARAM(0, CALU_K(clamp_shift((int32_t)SHIFT_GAIN + 2 * (exp_ref - exp_fft[antenna]))));
    AK_ISSUE(AK_UNIT_CALU, CALU_MAG2, 1, 5);
  }
  add(WL_B_CHAN, 0u, WL_B_TABLE, T_FULL, WL_B_FFT1, 2u * N, 0u);
  add(WL_B_CHAN, N, WL_B_FFT0, 2u * N, WL_B_TABLE, T_FULL, 0u);
  add(WL_B_FFT1, 2u * N, WL_B_TABLE, T_FULL, WL_B_WORK1, P_SUM, 0u);

  /* largest sum, to slot 3, which the second long symbol's transforms
   * take only after it has been read */
  AK_SETDESC(0, wl_w0(P_SUM, 0u, N), wl_lin(WL_B_WORK1, AK_DIR_READ));
  AK_SETPARAM(0, 1u);
  AK_ISSUE(AK_UNIT_CALU, CALU_MAX, 3, 1);
}

/* Reciprocal index per bin, rnd(511 s 2^range / 2^15), into CHAN beside the
 * copy of the table. The job reports to slot 1 on CMAC0, so that the second
 * long symbol's transform of antenna 1 completes after it. */
static void index_issue(uint32_t range)
{
  AK_SETDESC(0, wl_w0(P_SUM, 0u, N), wl_lin(WL_B_WORK1, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(L_SCALE, 1u, N), AK_DESC_W1(L_SCALE, L_SCALE + 3u, WL_B_LLR, AK_AM_CIRC, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(C_INDEX, 0u, N), wl_lin(WL_B_CHAN, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_SHIFT(15u - range));
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 1, 7);
}

/* Scale of the reciprocal index. The power sums of a packet span a small
 * part of the 16 bits, and at an index below about 20 the table's steps
 * reach several per cent, which 64-QAM cannot take in a faded bin. The
 * largest sum is therefore brought just under 2^15 by a shift of range
 * bits, and the gathered reciprocal is 2^range too small, which the scaling
 * of the estimate makes up. */
static uint32_t power_range(void)
{
  uint32_t largest;
  uint32_t range;

  ak_vwait(1u << AK_UNIT_CALU);
  largest = AK_VRES(3, 1, 0) & 0xFFFFu;
  range = 14u - wl_log2(largest | 1u);
  return range > RANGE_MAX ? RANGE_MAX : range;
}

/* Gather of 2^24 / s per bin through the index (ak_mem section 3.3) into
 * T_FULL */
static void gather_issue(void)
{
  AK_SETDESC(0, wl_w0(C_RECIP, C_INDEX, N),
             AK_DESC_W1(C_RECIP, C_RECIP + RECIPROCALS - 1u, WL_B_CHAN, AK_AM_INDIRECT, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(T_FULL, 0u, N), wl_lin(WL_B_TABLE, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_COPY, 1, 5);
}

/* The first long symbol, transformed at a guessed start, gives the timing
 * from its phase slope and the per-bin power for the reciprocal gains. The
 * second, at the true start, gives H, which is scaled by the reciprocal
 * into CHAN at 256 a at twice the long symbol's level. Returns the start of
 * the first long symbol less the back-off, or all ones for a detect that
 * is no long training. */
static uint32_t estimate(uint32_t guess, uint32_t freq)
{
  uint32_t antenna;
  uint32_t slope_re;
  uint32_t slope_im;
  int32_t re;
  int32_t im;
  int32_t shift;
  uint32_t long_first;
  uint32_t range;

  front_issue(guess, freq, 0u);
  front_wait();
  exp_ref = exp_fft[0];
  exp_long = exp_fft[0];
  for (antenna = 1; antenna < ANTENNAS; antenna++) {
    exp_long = exp_fft[antenna] > exp_long ? exp_fft[antenna] : exp_long;
  }
  slope_issue();
  power_issue();
  ak_vwait((1u << AK_UNIT_CMAC0) | (1u << AK_UNIT_CMAC1));
  slope_re = AK_VRES(0, 1, 0);
  slope_im = AK_VRES(2, 1, 0);
  re = (int16_t)(slope_re & 0xFFFFu) + (int16_t)(slope_im & 0xFFFFu);
  im = (int16_t)(slope_re >> 16) + (int16_t)(slope_im >> 16);
  if (wl_magnitude(re, im) < COHERENT_MIN) {
    /* Neighbouring bins of a long training agree in phase; a tone or noise
     * that passed the detector does not, and is rejected here rather than
     * at the header. The transforms scale their output to the full 16
     * bits, so the sum is about 13,000 for a long training at the seeds'
     * SNR, about 1,400 at 1 dB, where noise sets the scale, and below 250
     * for noise alone. */
    return NOT_FOUND;
  }
  range = power_range();
  index_issue(range);
  shift = (wl_atan2(im, re) + (1 << 23)) >> 24;
  long_first = guess - (uint32_t)shift - BACKOFF;

  /* second long symbol at the true start, in the frame of the data symbols */
  (void)wl_ring_wait(WL_CHAN_OFDM, long_first + N, N, AK_EV_WMARK0);
  front_issue(long_first + N, freq, freq * N);
  front_wait();
  AK_CAP_REL(WL_CHAN_OFDM) = (long_first + 2u * N) & 0xFFFFu;
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    exp_long = exp_fft[antenna] > exp_long ? exp_fft[antenna] : exp_long;
    vmul(cluster(antenna), fft_bank(antenna), N * (antenna & 1u), WL_B_TABLE, T_SIGN, work_bank(antenna),
         N * (antenna & 1u), CMAC_SHIFT(clamp_shift((int32_t)SHIFT_CHAN + exp_ref - exp_fft[antenna])));
  }
  gather_issue();
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    vmul(cluster(antenna), work_bank(antenna), N * (antenna & 1u), WL_B_TABLE, T_FULL, WL_B_CHAN, N * antenna,
         CMAC_SHIFT(SHIFT_NORM - range));
  }
  return long_first;
}

/* ============================================================================
 * Combining and demapping of one symbol
 * ============================================================================ */

/* VMUL lane sums (ak_cmac unit document, 5.8): products of lanes 0 and 1
 * and of lanes 2 and 3 summed, and a right shift of the A operand per lane */
#define CMAC_SUM_PAIR     (1u << 6)
#define CMAC_ALIGN(r, m)  ((r) << (4u * (m)))
#define ALIGN_MAX         15u

/* conj(H) Y summed over the antenna pair of one cluster into its work bank
 * at 0, in natural bin order. Both antennas sit 256 words apart in the FFT
 * bank and in CHAN, so a bit-reversed read over 512 words puts the two
 * antennas of one bin in neighbouring lanes, and a bit-reversed write of
 * 256 words puts the bins back in order. The antenna with the larger shift
 * has its spectrum shifted right by the difference, so both products are at
 * the exponent of the long symbols. */
static void pair_sum(uint32_t pair)
{
  uint32_t antenna = 2u * pair;
  uint32_t shift0 = clamp_shift((int32_t)SHIFT_COMB + exp_long - exp_fft[antenna]);
  uint32_t shift1 = clamp_shift((int32_t)SHIFT_COMB + exp_long - exp_fft[antenna + 1u]);
  uint32_t shift = shift0 < shift1 ? shift0 : shift1;
  uint32_t align0 = shift0 - shift > ALIGN_MAX ? ALIGN_MAX : shift0 - shift;
  uint32_t align1 = shift1 - shift > ALIGN_MAX ? ALIGN_MAX : shift1 - shift;

  AK_SETDESC(0, wl_w0(0u, 9u, 2u * N), AK_DESC_W1(0u, 1023u, fft_bank(antenna), AK_AM_BITREV, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(2u * N * pair, 9u, 2u * N), AK_DESC_W1(0u, 1023u, WL_B_CHAN, AK_AM_BITREV, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(0u, 8u, N), AK_DESC_W1(0u, 1023u, work_bank(antenna), AK_AM_BITREV, AK_DIR_WRITE));
  AK_SETPARAM(0, CMAC_SHIFT(shift) | CMAC_CONJ | CMAC_SUM_PAIR);
  AK_SETPARAM(1, CMAC_ALIGN(align0, 0u) | CMAC_ALIGN(align1, 1u) | CMAC_ALIGN(align0, 2u) | CMAC_ALIGN(align1, 3u));
  if (pair == 0u) {
    AK_ISSUE(AK_UNIT_CMAC0, CMAC_VMUL, 1, 7);
  } else {
    AK_ISSUE(AK_UNIT_CMAC1, CMAC_VMUL, 1, 7);
  }
}

/* Sum over antennas of conj(H) Y, at the exponent of the long symbols, into
 * T_FULL: each cluster sums its pair, and one add joins the two. The add
 * reports to slot 0, which is cleared first, so that its completion can be
 * polled while later jobs run. */
static void combine_issue(void)
{
  pair_sum(0u);
  pair_sum(1u);
  (void)AK_VRES(0, 0, 1);
  add(WL_B_WORK0, 0u, WL_B_WORK1, 0u, WL_B_TABLE, T_FULL, 1u);
}

/* Every completion posts JOB, so the context sleeps between checks */
static void combine_wait(void)
{
  while (!(AK_VRES(0, 0, 0) & AK_RES_VALID)) {
    (void)ak_wait(AK_EV_JOB);
  }
}

/* Common phase and amplitude from the pilots, which are all +1. Returns the
 * phase, and the level spacing d through spacing. */
static int32_t pilots(uint32_t bits_per, uint32_t *spacing)
{
  uint32_t mean;
  int32_t re;
  int32_t im;

  /* mean of the pilot bins by a dot product with ones, read through the
   * pilot index; eight scalar bank reads would take longer */
  AK_SETDESC(0, wl_w0(T_FULL, T_PILOT_IDX, PILOTS), AK_DESC_W1(0u, 1023u, WL_B_TABLE, AK_AM_INDIRECT, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(L_ONE, 1u, PILOTS), AK_DESC_W1(L_ONE, L_ONE + 3u, WL_B_LLR, AK_AM_CIRC, AK_DIR_READ));
  AK_SETPARAM(0, CMAC_SHIFT(3));
  AK_ISSUE(AK_UNIT_CMAC0, CMAC_DOT, 0, 3);
  ak_vwait(1u << AK_UNIT_CMAC0);
  mean = AK_VRES(0, 1, 1);
  re = (int16_t)(mean & 0xFFFFu);
  im = (int16_t)(mean >> 16);
  *spacing = (wl_magnitude(re, im) * level_scale[bits_per]) >> 15;
  return wl_atan2(im, re);
}

/* LLRs of the data bins, read through the index table, into a buffer of
 * the LLR bank */
static void demap(uint32_t rate, uint32_t spacing, uint32_t buffer)
{
  uint32_t llrs = DATA * rate_bits[rate];
  uint32_t log_spacing = wl_log2(spacing + 1u);
  uint32_t k = log_spacing > 2u ? log_spacing - 2u : 0u;

  AK_SETDESC(0, wl_w0(T_FULL, T_DATA_IDX, DATA), AK_DESC_W1(0u, 1023u, WL_B_TABLE, AK_AM_INDIRECT, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(L_BUFFER * buffer, 0u, (llrs + 3u) / 4u), wl_lin(WL_B_LLR, AK_DIR_WRITE));
  AK_SETPARAM(0, rate_mod[rate] | CALU_K(k));
  AK_SETPARAM(1, (spacing & 0xFFFFu) | (1u << 16));
  AK_ISSUE(AK_UNIT_CALU, CALU_DEMAP, 1, 5);
}

/* ============================================================================
 * Back: deinterleaving, Viterbi and the packet's bits
 * ============================================================================ */

/* Words that a job of a chain has completed, by which the next job's
 * output moves on (ak_vit section 4.3) */
static uint32_t decoded_words;

/* One Viterbi job; returns the bits written, or 0 on a failed job */
static uint32_t decode(uint32_t llrs, uint32_t steps, uint32_t punct, uint32_t flags, uint32_t from, uint32_t to)
{
  AK_SETDESC(0, wl_w0(from, 0u, (llrs + 3u) / 4u), wl_lin(WL_B_COMB, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(to, 0u, OUT_WORDS), AK_DESC_W1(K_OUT, 1023u, WL_B_BACK, AK_AM_LINEAR, AK_DIR_WRITE));
  AK_SETPARAM(0, VIT_POLY_133_171 | flags);
  AK_SETPARAM(1, steps | (K_STATE << 16));
  AK_SETPARAM(2, punct);
  AK_ISSUE(AK_UNIT_VIT, VIT_DECODE, 0, 3);
  ak_vwait(1u << AK_UNIT_VIT);
  if (((AK_VRES(0, 0, 0) >> 4) & 7u) != 0u) {
    return 0u;
  }
  decoded_words = (AK_VRES(0, 2, 0) >> 6) & 0x3FFu;
  return (uint32_t)WL_RES(0, 0);
}

static void deinterleave(uint32_t llrs, uint32_t buffer, uint32_t to)
{
  AK_SETDESC(0, wl_w0(L_BUFFER * buffer, 0u, (llrs + 3u) / 4u), wl_lin(WL_B_LLR, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(to, 0u, (llrs + 3u) / 4u), wl_lin(WL_B_COMB, AK_DIR_WRITE));
  AK_SETPARAM(0, (llrs / 8u) | (8u << 11));
  AK_ISSUE(AK_UNIT_BIT, BIT_DEINT_RC, 0, 3);
}

/* Descrambling with seed recovery, CRC-32 over the payload, and the DMA to
 * system memory */
static void packet_end(uint32_t position, uint32_t rate, uint32_t length, uint32_t index, uint32_t trig,
                       uint32_t start)
{
  uint32_t crc_ok;

  AK_SETDESC(0, wl_w0(K_BITS, 0u, (position + 31u) / 32u), wl_lin(WL_B_BACK, AK_DIR_READ));
  AK_SETDESC(1, wl_w0(C_PLAIN, 0u, (position + 31u) / 32u), wl_lin(WL_B_COMB, AK_DIR_WRITE));
  AK_SETPARAM(0, position | BIT_RECOVER);
  AK_SETPARAM(1, BIT_POLY_X7_X4);
  AK_SETPARAM(2, 0u);
  AK_ISSUE(AK_UNIT_BIT, BIT_DESCRAMBLE, 0, 3);
  ak_vwait(1u << AK_UNIT_BIT);
  crc_ok = wl_crc_check(WL_B_COMB, C_PLAIN + 1u, 8u * length, 32u, 0x04C11DB7u, 0xFFFFFFFFu, 0xFFFFFFFFu);
  if (crc_ok) {
    crc_ok = wl_dma_out(WL_B_COMB, C_PLAIN + 1u, length, WL_SYS_OFDM + WL_SYS_SLOT * (index % WL_RECORD_MAX)) == 0u;
  }
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_DONE, rate, length, crc_ok, start);
  wl_slack(WL_KIND_PACKET, end_deadline[index & 3u]);
}

/* Symbol 0 is the header, decoded by the front itself. The back takes data
 * symbols 1 to packet_symbols and finishes the packet, while the front may
 * already receive the next one. */
void wl_ofdm_back_task(void)
{
  uint32_t position = 0;
  uint32_t rate = 0;
  uint32_t symbols = 0;
  uint32_t length = 0;
  uint32_t index = 0;
  uint32_t trig = 0;
  uint32_t start = 0;
  uint32_t at = K_BITS;

  for (;;) {
    uint32_t symbol;
    uint32_t bits;

    while (consumed >= produced) {
      (void)ak_wait(AK_EV_SW);
    }
    symbol = consumed + 1u;
    if (symbol == 1u) {
      rate = packet_rate;
      symbols = packet_symbols;
      length = packet_length;
      index = packet_index;
      trig = packet_trig;
      start = packet_start;
      position = 0;
      at = K_BITS;
    }

    deinterleave(DATA * rate_bits[rate], symbol & 1u, C_DEINT);
    bits = decode(DATA * rate_bits[rate], rate_dbps[rate], rate_punct[rate],
                  (symbol == 1u ? VIT_FIRST : VIT_CONT) | (symbol == symbols ? (VIT_LAST | VIT_TRUNC) : 0u),
                  C_DEINT, at);

    /* the LLR buffer is free once the decoder has read it */
    consumed = symbol;
    ak_post(WL_CTX_OFDM);
    at += decoded_words;
    position += bits;
    if (symbol == symbols) {
      packet_end(position, rate, length, index, trig, start);
      /* The group is marked done only while the front waits for a detect,
       * because a detect meanwhile has armed the deadline of the next
       * packet. */
      back_busy = 0;
      if (front_idle) {
        ak_done();
      }
      ak_post(WL_CTX_OFDM);
    }
  }
}

/* ============================================================================
 * Packet
 * ============================================================================ */

/* The deadline being replaced has been met, so its slack is taken first */
static void rearm_for(uint32_t last_sample, uint32_t latency, uint32_t kind)
{
  uint32_t wr = AK_CAP_WRIDX(WL_CHAN_OFDM) & 0xFFFFu;
  int32_t ahead = (int16_t)(last_sample - wr);
  int32_t cycles = ahead * (int32_t)CYCLES_PER_SAMPLE + (int32_t)latency;

  wl_slack(armed_kind, armed_deadline);
  armed_deadline = wl_rearm(cycles > 0 ? (uint32_t)cycles : 1u);
  armed_kind = kind;
}

/* A header that fails its check is a false detect, and lost samples leave
 * the packet unreadable. Either way the group is aborted, its banks go home
 * and the channel is re-armed. */
static void reject(uint32_t index, uint32_t trig, uint32_t stage, uint32_t rate, uint32_t length, uint32_t start)
{
  /* The abort restarts the back too, so it must first finish the packet
   * before this one. */
  while (back_busy && packet_index != index) {
    (void)ak_wait(AK_EV_SW);
  }
  wl_record(WL_CHAN_OFDM, index, trig, stage, rate, length, 0u, start);
  ak_abort(WL_GROUP_OFDM);
}

/* Search point at the end of the packet (ak_dfe section 3.10), written
 * while its last symbol is received. It discards a fire held from inside
 * the packet, so that the one held trigger is left for the packet behind.
 * Without it the stale trigger came back with a full ring and the sample of
 * the return cycle, inside the next short training, was dropped before the
 * program could release the ring. */
static void search_from(uint32_t index)
{
  AK_CAP_TRIG(WL_CHAN_OFDM) = CAP_FROM | ((index & 0xFFFFu) << 16);
}

/* Delayed autocorrelation at the short training period over count samples
 * from first, summed over the antennas. A job may not name one bank twice,
 * so the earlier samples are copied first. With energy set, the power of
 * the same samples is summed too and returned. */
static uint32_t lag_sum(uint32_t first, uint32_t count, int32_t *re, int32_t *im, uint32_t energy)
{
  uint32_t antenna;
  uint32_t pass;
  uint32_t power = 0;

  (void)wl_ring_wait(WL_CHAN_OFDM, first, count + SHORT_PERIOD, AK_EV_WMARK0);
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    wl_rot_ring(WL_RING(antenna), first, 1u, work_bank(antenna), N * (antenna & 1u), count, 0u, 0u, 1u);
  }
  *re = 0;
  *im = 0;
  for (pass = 0; pass < (energy ? 2u : 1u); pass++) {
    for (antenna = 0; antenna < ANTENNAS; antenna++) {
      AK_SETDESC(0, wl_w0((first + (pass ? 0u : SHORT_PERIOD)) & 1023u, 1u, count), wl_ring(WL_RING(antenna)));
      AK_SETDESC(1, wl_w0(N * (antenna & 1u), 0u, count), wl_lin(work_bank(antenna), AK_DIR_READ));
      AK_SETPARAM(0, CMAC_SHIFT(19) | CMAC_CONJ);
      switch (antenna) {
        case 0: AK_ISSUE(AK_UNIT_CMAC0, CMAC_DOT, 0, 3); break;
        case 1: AK_ISSUE(AK_UNIT_CMAC0, CMAC_DOT, 1, 3); break;
        case 2: AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 2, 3); break;
        default: AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 3, 3); break;
      }
    }
    ak_vwait((1u << AK_UNIT_CMAC0) | (1u << AK_UNIT_CMAC1));
    for (antenna = 0; antenna < ANTENNAS; antenna++) {
      uint32_t result;

      switch (antenna) {
        case 0: result = AK_VRES(0, 1, 0); break;
        case 1: result = AK_VRES(1, 1, 0); break;
        case 2: result = AK_VRES(2, 1, 0); break;
        default: result = AK_VRES(3, 1, 0); break;
      }
      if (pass) {
        power += (uint32_t)(int32_t)(int16_t)(result & 0xFFFFu);
      } else {
        *re += (int16_t)(result & 0xFFFFu);
        *im += (int16_t)(result >> 16);
      }
    }
  }
  return power;
}

static uint32_t short_turn(int32_t angle)
{
  return angle < SHORT_TURN && angle > -SHORT_TURN;
}

/* Windows of PROBE_COUNT samples from first on, in steps of PROBE_STEP, up
 * to last. Returns the first window that holds a short training: periodic
 * (the lag sum at least a quarter of the power) and turning slowly. Periodic
 * windows that turn faster are passed over; a window that is not periodic
 * ends the search when through_noise is clear. A trigger held meanwhile
 * ends it too, because the channel then has the next start. */
static uint32_t search(uint32_t first, uint32_t last, uint32_t through_noise)
{
  for (; (int16_t)(last - first) > 0; first += PROBE_STEP) {
    int32_t re;
    int32_t im;
    uint32_t power;

    if (AK_CAP_STAT(WL_CHAN_OFDM) & CAP_HELD) {
      break;
    }
    power = lag_sum(first, PROBE_COUNT, &re, &im, 1u);
    /* Noise alone gives about 1/16 of the power over 64 samples of four
     * antennas, and a short training at 0 dB about 1/2, so the test takes
     * a quarter. Half lost short trainings below about 2 dB. */
    if (power == 0u || 4u * wl_magnitude(re, im) < power) {
      if (!through_noise) {
        break;
      }
    } else if (short_turn(wl_atan2(im, re))) {
      return first;
    }
  }
  return NOT_FOUND;
}

static void packet(void)
{
  uint32_t start;
  uint32_t trig;
  uint32_t antenna;
  int32_t re;
  int32_t im;
  int32_t angle;
  uint32_t freq;
  uint32_t phase;
  uint32_t long_first;
  uint32_t header;
  uint32_t rate;
  uint32_t length;
  uint32_t symbols;
  uint32_t symbol;
  uint32_t first;
  uint32_t bits;
  uint32_t spacing;
  uint32_t crc_ok;
  uint32_t index;
  uint32_t found;
  uint32_t retried = 0;
  uint32_t drops;

  /* A fire inside the packet just received was held while the ring was
   * out. It took the place of the fire of a packet close behind that one,
   * which is looked for from the end of the last packet up to the samples
   * held now. The held trigger came back with a full ring, so the samples
   * of the last packet are released first to stop the drops. Without a
   * packet the ring goes back, and the deadline that the detect armed is
   * cleared here if the back has already finished. */
  trig = AK_CAP_TRIGIDX(WL_CHAN_OFDM) & 0xFFFFu;
  if (have_last && (int16_t)(trig - last_end) < 0) {
    AK_CAP_REL(WL_CHAN_OFDM) = last_end;
    found = search(last_end + 16u, (AK_CAP_WRIDX(WL_CHAN_OFDM) & 0xFFFFu) + PROBE_STEP, 1u);
    if (found == NOT_FOUND) {
      for (antenna = 0; antenna < ANTENNAS; antenna++) {
        ak_release(WL_RING(antenna));
      }
      front_idle = 1;
      if (!back_busy) {
        ak_done();
      }
      return;
    }
    trig = found + SEARCH_TRIG;
  }
  drops = AK_CAP_DROP(WL_CHAN_OFDM);
  armed_kind = WL_KINDS;
  index = packets++;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(start));
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_DETECT, 0u, 0u, 0u, start);

  /* The reciprocal table is gathered from CHAN, which no transform uses
   * before the estimate is scaled, so a copy goes there now. */
  AK_SETDESC(0, wl_w0(W_RECIP, 0u, RECIPROCALS), wl_lin(WL_B_WORK0, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(C_RECIP, 0u, RECIPROCALS), wl_lin(WL_B_CHAN, AK_DIR_WRITE));
  AK_ISSUE(AK_UNIT_CALU, CALU_COPY, 1, 5);

  for (;;) {
    /* coarse offset over the short training, all antennas; a retry keeps
     * the offset of the first short training */
    if (!retried) {
      (void)lag_sum(trig - COARSE_FROM, COARSE_COUNT, &re, &im, 0u);

      /* A tone also passes the detector, and a packet right behind it
       * keeps the detector from firing again, so that packet is looked for
       * here. */
      angle = wl_atan2(im, re);
      if (!short_turn(angle)) {
        found = (AK_CAP_STAT(WL_CHAN_OFDM) & CAP_HELD) ? NOT_FOUND
                                                       : search(trig + PROBE_STEP, trig + SEARCH_SPAN, 0u);
        if (found == NOT_FOUND) {
          reject(index, trig, WL_STAGE_REJECT, 0u, 0u, start);
        }
        trig = found + SEARCH_TRIG;
        continue;
      }
      freq = (uint32_t)(-(angle / (int32_t)SHORT_PERIOD));
    }

    /* channel estimate and timing from the long symbols */
    (void)wl_ring_wait(WL_CHAN_OFDM, trig + LONG_GUESS, N, AK_EV_WMARK0);
    long_first = estimate(trig + LONG_GUESS, freq);
    if (long_first != NOT_FOUND) {
      break;
    }

    /* A short training where the long one should be means another one
     * right behind, for which the detector has not fired again, so the
     * long training is tried one short training later, up to RETRIES
     * times. The samples before the new trigger are released, because the
     * ring holds only four short trainings past the first trigger. */
    if (retried == RETRIES || (AK_CAP_STAT(WL_CHAN_OFDM) & CAP_HELD)) {
      reject(index, trig, WL_STAGE_REJECT, 0u, 0u, start);
    }
    if (search(trig + LONG_GUESS, trig + LONG_GUESS + 1u, 0u) == NOT_FOUND) {
      reject(index, trig, WL_STAGE_REJECT, 0u, 0u, start);
    }
    trig += 8u * SHORT_PERIOD;
    AK_CAP_REL(WL_CHAN_OFDM) = trig & 0xFFFFu;
    retried++;
  }
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_SYNC, 0u, 0u, 0u, start);

  /* header symbol: BPSK, rate 1/2, decoded here up to the tail after the
   * CRC; the fill bits after it are not decoded */
  first = long_first + 2u * N + CP;
  rearm_for(first + N, SYMBOL_LATENCY, WL_KIND_HEADER);
  (void)wl_ring_wait(WL_CHAN_OFDM, first, N, AK_EV_WMARK0);
  front_issue(first, freq, freq * (first - long_first));
  front_wait();
  combine_issue();
  combine_wait();
  phase = (uint32_t)-pilots(1u, &spacing);

  /* The header has its own buffers, because the back may still be decoding
   * the packet before this one. */
  demap(0u, spacing, L_HEADER);
  deinterleave(DATA, L_HEADER, C_HEADER);
  bits = decode(DATA, HEADER_STEPS, VIT_PUNCT_12, VIT_FIRST | VIT_LAST, C_HEADER, K_HEADER);
  crc_ok = bits == HEADER_STEPS && wl_crc_check(WL_B_BACK, K_HEADER, 16u, 16u, 0x1021u, 0xFFFFu, 0u);
  header = AK_BANK_WORD(WL_B_BACK, K_HEADER);
  rate = header & 0xFu;
  length = (header >> 4) & 0xFFFu;
  if (!crc_ok || rate > 6u || length == 0u || length > MAX_LENGTH) {
    reject(index, trig, WL_STAGE_REJECT, rate, length, start);
  }
  symbols = (32u + 8u * length + 32u + 6u + rate_dbps[rate] - 1u) / rate_dbps[rate];
  wl_record(WL_CHAN_OFDM, index, trig, WL_STAGE_HEADER, rate, length, 0u, start);
  while (back_busy) {
    (void)ak_wait(AK_EV_SW);
  }
  packet_rate = rate;
  packet_symbols = symbols;
  packet_length = length;
  packet_index = index;
  packet_trig = trig;
  packet_start = start;
  produced = 0;
  consumed = 0;
  back_busy = 1;

  /* Data symbols. Each symbol is demapped as soon as its sums are in, and
   * the pilots' phase of each symbol turns the next one's rotation, so the
   * next transforms are issued once its samples are held. Every job of this
   * symbol that reports to a slot is issued before the next transforms,
   * whose exponents are read from slots 0 to 3, so that no later completion
   * overwrites them. */
  first += SYMBOL;
  rearm_for(first + N, SYMBOL_LATENCY, WL_KIND_SYMBOL);
  if (symbols == 1u) {
    search_from(first + N);
  }
  (void)wl_ring_wait(WL_CHAN_OFDM, first, N, AK_EV_WMARK0);
  front_issue(first, freq, freq * (first - long_first) + phase);
  for (symbol = 1; symbol <= symbols; symbol++) {
    front_wait();
    AK_CAP_REL(WL_CHAN_OFDM) = (first + N - PRE) & 0xFFFFu;
    combine_issue();
    combine_wait();
    if (AK_CAP_DROP(WL_CHAN_OFDM) != drops) {
      /* samples were dropped, so the ring indexes no longer follow the air */
      reject(index, trig, WL_STAGE_OVERFLOW, rate, length, start);
    }
    phase -= (uint32_t)pilots(rate_bits[rate], &spacing);
    while (symbol > consumed + 2u) {
      (void)ak_wait(AK_EV_SW);
    }
    demap(rate, spacing, symbol & 1u);
    if (symbol == symbols) {
      rearm_for(first + N, PACKET_LATENCY, WL_KIND_PACKET);
      end_deadline[index & 3u] = armed_deadline;
    }
    produced = symbol;
    ak_post(WL_CTX_OFDM_BACK);
    if (symbol < symbols) {
      first += SYMBOL;
      rearm_for(first + N, SYMBOL_LATENCY, WL_KIND_SYMBOL);
      if (symbol + 1u == symbols) {
        search_from(first + N);
      }
      (void)wl_ring_wait(WL_CHAN_OFDM, first, N, AK_EV_WMARK0);
      front_issue(first, freq, freq * (first - long_first) + phase);
    }
  }

  last_end = (first + N) & 0xFFFFu;
  have_last = 1u;

  /* The ring goes back as soon as its samples are read, so that a packet
   * right behind this one finds room while the back finishes this one. */
  for (antenna = 0; antenna < ANTENNAS; antenna++) {
    ak_release(WL_RING(antenna));
  }
}

/* ============================================================================
 * Task
 * ============================================================================ */

void wl_ofdm_task(void)
{
  uint32_t bank;

  produced = 0;
  consumed = 0;
  back_busy = 0;
  front_idle = 1;
  for (bank = WL_B_FFT0; bank <= WL_B_TABLE; bank++) {
    ak_claim(bank);
  }
  if (!tables_ready) {
    wl_slack_clear(WL_KIND_HEADER, WL_KIND_PACKET);
  }
  build_tables();

  /* The channel is configured on the first start only, because an abort
   * restart finds it re-armed by the abort itself. */
  if ((AK_CAP_STAT(WL_CHAN_OFDM) & 7u) == 0u) {
    AK_CAP_CFG(WL_CHAN_OFDM) = 0xFu | (WL_GROUP_OFDM << 8);
    AK_CAP_BANKS(WL_CHAN_OFDM) = 0x3210u;
    AK_CAP_PRE(WL_CHAN_OFDM) = PRE;
    AK_CAP_WMARK(WL_CHAN_OFDM) = 0u;
    /* Port 0, delay 32 and window 32 (field value 0 for both). The power
     * gate is off (GATE 0) because the noise floor is not frozen during a
     * packet and would block the next back-to-back preamble; noise that
     * passes the thresholds is a false detect that the header check
     * rejects. */
    AK_REG(AK_CAP_BASE(WL_CHAN_OFDM) + 0x30u) = 0u | (1u << 4) | (8u << 24);
    AK_REG(AK_CAP_BASE(WL_CHAN_OFDM) + 0x34u) = 150u | (120u << 8) | (0u << 16) | (32u << 24);
    AK_CAP_CTRL(WL_CHAN_OFDM) = 1u;
  }

  /* Giving the ring back at the end of a packet puts the channel in
   * overwrite, or applies a trigger held meanwhile, whose history is still
   * in the ring. */
  for (;;) {
    front_idle = 1;
    (void)ak_wait(AK_EV_DETECT0);
    front_idle = 0;
    packet();
  }
}
