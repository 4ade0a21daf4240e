/* =============================================================================
 * wl_common.c : helpers shared by the two receive programs
 * ============================================================================= */

#include <stdint.h>

#include "wl_fw.h"

/* ============================================================================
 * Angle of a complex value, 2^32 a turn
 * ============================================================================ */

/* atan(r) for r = 0 to 1 in Q15, as r (c1 + c3 r^2 + ... + c9 r^8) in units
 * of 2^-18 turn, within 2.5 units (6e-5 rad) */
static const int32_t atan_coeff[5] = {870, -3553, 7517, -13781, 41716};

int32_t wl_atan2(int32_t y, int32_t x)
{
  uint32_t ax = x < 0 ? 0u - (uint32_t)x : (uint32_t)x;
  uint32_t ay = y < 0 ? 0u - (uint32_t)y : (uint32_t)y;
  uint32_t large = ax > ay ? ax : ay;
  uint32_t small = ax > ay ? ay : ax;
  int32_t ratio;
  int32_t square;
  int32_t sum;
  int32_t angle;
  int k;

  if (large == 0u) {
    return 0;
  }

  /* ratio of the smaller to the larger part in Q15, one divide */
  if (large >= 1u << 24) {
    large >>= 8;
    small >>= 8;
  }
  while (large >= 1u << 16) {
    large >>= 1;
    small >>= 1;
  }
  ratio = (int32_t)((small << 15) / large);

  /* polynomial in r^2 */
  square = (ratio * ratio + (1 << 14)) >> 15;
  sum = atan_coeff[0];
  for (k = 1; k < 5; k++) {
    sum = atan_coeff[k] + ((sum * square + (1 << 14)) >> 15);
  }
  angle = ((sum * ratio + (1 << 14)) >> 15) << 14;

  /* octant and quadrant */
  if (ay > ax) {
    angle = (1 << 30) - angle;
  }
  if (x < 0) {
    angle = (int32_t)(0x80000000u - (uint32_t)angle);
  }
  return y < 0 ? -angle : angle;
}

/* ============================================================================
 * Capture ring
 * ============================================================================ */

/* Releases the ring up to first (or up to the write index if the samples
 * have not arrived yet), then waits until count samples from first are
 * held. Returns the write index seen last. */
uint32_t wl_ring_wait(uint32_t chan, uint32_t first, uint32_t count, uint32_t event)
{
  uint32_t wr = AK_CAP_WRIDX(chan) & 0xFFFFu;
  uint32_t release = ((int16_t)(first - wr) <= 0) ? first : wr;

  AK_CAP_REL(chan) = release & 0xFFFFu;
  for (;;) {
    wr = AK_CAP_WRIDX(chan) & 0xFFFFu;
    if ((int16_t)(wr - (first + count)) >= 0) {
      return wr;
    }
    AK_CAP_WMARK(chan) = (first + count - release) & 0x7FFu;
    ak_wait(event);
  }
}

/* ============================================================================
 * Jobs used by both programs
 * ============================================================================ */

/* Correlation of the ring with itself at a delay. A job may not name one
 * bank twice, so the earlier samples are first copied to copy_bank at 0. */
void wl_dot_ring(uint32_t unit, uint32_t ring, uint32_t first, uint32_t delay, uint32_t copy_bank,
                 uint32_t count, uint32_t shift, int32_t *re, int32_t *im)
{
  uint32_t result;

  wl_rot_ring(ring, first, 1u, copy_bank, 0u, count, 0u, 0u, 0u);
  ak_vwait(1u << AK_UNIT_CALU);
  AK_SETDESC(0, wl_w0((first + delay) & 1023u, 1u, count), wl_ring(ring));
  AK_SETDESC(1, wl_w0(0u, 0u, count), wl_lin(copy_bank, AK_DIR_READ));
  AK_SETPARAM(0, CMAC_SHIFT(shift) | CMAC_CONJ);
  if (unit == AK_UNIT_CMAC0) {
    AK_ISSUE(AK_UNIT_CMAC0, CMAC_DOT, 0, 3);
  } else {
    AK_ISSUE(AK_UNIT_CMAC1, CMAC_DOT, 0, 3);
  }
  ak_vwait(1u << unit);
  result = AK_VRES(0, 1, 1);
  *re = (int16_t)(result & 0xFFFFu);
  *im = (int16_t)(result >> 16);
}

/* Rotation of ring samples first, first + step, ... by the NCO into a
 * linear area; the caller waits */
void wl_rot_ring(uint32_t ring, uint32_t first, uint32_t step, uint32_t dst_bank, uint32_t dst_base,
                 uint32_t count, uint32_t freq, uint32_t phase, uint32_t slot)
{
  AK_SETDESC(0, wl_w0(first & 1023u, step, count), wl_ring(ring));
  AK_SETDESC(2, wl_w0(dst_base, 0u, count), wl_lin(dst_bank, AK_DIR_WRITE));
  AK_SETPARAM(1, freq);
  AK_SETPARAM(2, phase);
  switch (slot) {
    case 0: AK_ISSUE(AK_UNIT_CALU, CALU_ROT, 0, 5); break;
    case 1: AK_ISSUE(AK_UNIT_CALU, CALU_ROT, 1, 5); break;
    case 2: AK_ISSUE(AK_UNIT_CALU, CALU_ROT, 2, 5); break;
    default: AK_ISSUE(AK_UNIT_CALU, CALU_ROT, 3, 5); break;
  }
}

/* CRC over bits of a bit stream, the received CRC following them with its
 * highest coefficient first; returns the match flag */
uint32_t wl_crc_check(uint32_t bank, uint32_t base, uint32_t bits, uint32_t width, uint32_t poly,
                      uint32_t init, uint32_t xorout)
{
  AK_SETDESC(0, wl_w0(base, 0u, (bits + width + 31u) / 32u), wl_lin(bank, AK_DIR_READ));
  AK_SETPARAM(0, bits | (width << 16) | BIT_CRC_REFIN | BIT_CRC_REFOUT);
  AK_SETPARAM(1, poly);
  AK_SETPARAM(2, init);
  AK_SETPARAM(3, xorout);
  AK_ISSUE(AK_UNIT_BIT, BIT_CRC, 0, 1);
  ak_vwait(1u << AK_UNIT_BIT);
  return ((AK_VRES(0, 0, 0) >> 4) & 7u) == 0u && (AK_VRES(0, 2, 1) & 1u);
}

/* Bytes from a bank to system memory; returns the completion status */
uint32_t wl_dma_out(uint32_t bank, uint32_t base, uint32_t bytes, uint32_t address)
{
  AK_SETDESC(0, wl_w0(base, 0u, (bytes + 3u) / 4u), wl_lin(bank, AK_DIR_READ));
  AK_SETPARAM(0, address);
  AK_ISSUE(AK_UNIT_DMA, DMA_MOVE, 2, 1);
  ak_vwait(1u << AK_UNIT_DMA);
  return (AK_VRES(2, 0, 1) >> 4) & 7u;
}

/* ============================================================================
 * Magnitude and logarithm
 * ============================================================================ */

uint32_t wl_magnitude(int32_t re, int32_t im)
{
  uint32_t a = (uint32_t)(re < 0 ? -re : re);
  uint32_t b = (uint32_t)(im < 0 ? -im : im);
  uint32_t large = a > b ? a : b;
  uint32_t small = a > b ? b : a;

  /* max + 3/8 min, within 7 % */
  return large + ((3u * small) >> 3);
}

uint32_t wl_log2(uint32_t value)
{
  uint32_t bits = 0;

  if (value >= 1u << 16) { value >>= 16; bits += 16u; }
  if (value >= 1u << 8)  { value >>= 8;  bits += 8u; }
  if (value >= 1u << 4)  { value >>= 4;  bits += 4u; }
  if (value >= 1u << 2)  { value >>= 2;  bits += 2u; }
  if (value >= 1u << 1)  { bits += 1u; }
  return bits;
}

/* ============================================================================
 * Packet records
 * ============================================================================ */

void wl_record(uint32_t stream, uint32_t index, uint32_t trig, uint32_t stage, uint32_t rate,
               uint32_t length, uint32_t crc_ok, uint32_t start)
{
  volatile uint32_t *record = (volatile uint32_t *)(uintptr_t)(WL_RECORDS(stream) + 16u * (index % WL_RECORD_MAX));
  uint32_t now = wl_now();

  record[0] = trig;
  record[1] = stage | (rate << 8) | (crc_ok << 16);
  record[2] = length;
  record[3] = now - start;
}

/* ============================================================================
 * Deadline slack
 * ============================================================================ */

uint32_t wl_now(void)
{
  uint32_t now;

  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(now)); /* cycle CSR 0xC00 */
  return now;
}

void wl_slack_clear(uint32_t first, uint32_t last)
{
  volatile uint32_t *table = (volatile uint32_t *)(uintptr_t)WL_SLACKS;
  uint32_t kind;

  for (kind = first; kind <= last; kind++) {
    table[2u * kind] = 0x7FFFFFFFu;
    table[2u * kind + 1u] = 0u;
  }
}

void wl_slack(uint32_t kind, uint32_t deadline)
{
  volatile uint32_t *table = (volatile uint32_t *)(uintptr_t)WL_SLACKS;
  int32_t slack;

  if (kind >= WL_KINDS) {
    return;
  }
  slack = (int32_t)(deadline - wl_now());
  if (slack < (int32_t)table[2u * kind]) {
    table[2u * kind] = (uint32_t)slack;
  }
  table[2u * kind + 1u] += 1u;
}

/* Re-arms the group's deadline and returns it. The time is read before the
 * re-arm, so the returned deadline is at most a few cycles early and the
 * slack measured against it never too large. */
uint32_t wl_rearm(uint32_t cycles)
{
  uint32_t now = wl_now();

  ak_rearm(cycles);
  return now + cycles;
}
