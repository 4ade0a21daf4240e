/* =============================================================================
 * wl_common.c : helpers shared by the two receive programs
 * ============================================================================= */

#include <stdint.h>

#include "wl_fw.h"

/* ============================================================================
 * Angle of a complex value by CORDIC, 2^32 a turn
 * ============================================================================ */

static const int32_t cordic_angle[16] = {
  536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245,
  2670163,   1335087,   667544,    333772,   166886,   83443,    41722,    20861,
};

int32_t wl_atan2(int32_t y, int32_t x)
{
  int32_t angle = 0;
  int32_t step;
  int k;

  /* Fold into the right half plane, then scale down to keep the
   * CORDIC gain of about 1.65 inside 32 bits */
  if (x < 0) {
    angle = (y >= 0) ? (int32_t)0x80000000u : (int32_t)0x80000000u;
    x = -x;
    y = -y;
  }
  x >>= 2;
  y >>= 2;
  for (k = 0; k < 16; k++) {
    if (y > 0) {
      step = x + (y >> k);
      y -= x >> k;
      x = step;
      angle += cordic_angle[k];
    } else {
      step = x - (y >> k);
      y += x >> k;
      x = step;
      angle -= cordic_angle[k];
    }
  }
  return angle;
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

void wl_ring_give_back(uint32_t first_bank, uint32_t banks)
{
  uint32_t bank;

  for (bank = first_bank; bank < first_bank + banks; bank++) {
    ak_release(bank);
  }
}

/* ============================================================================
 * Jobs used by both programs
 * ============================================================================ */

void wl_dot(uint32_t unit, uint32_t a_bank, uint32_t a_base, uint32_t b_bank, uint32_t b_base,
            uint32_t count, uint32_t circular, int32_t *re, int32_t *im)
{
  uint32_t a_w1 = circular ? wl_circ(a_bank) : wl_lin(a_bank, AK_DIR_READ);
  uint32_t b_w1 = circular ? wl_circ(b_bank) : wl_lin(b_bank, AK_DIR_READ);
  uint32_t result;

  AK_SETDESC(0, wl_w0(a_base & 1023u, 1u, count), a_w1);
  AK_SETDESC(1, wl_w0(b_base & 1023u, 1u, count), b_w1);
  AK_SETPARAM(0, CMAC_SHIFT(8) | CMAC_CONJ);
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

void wl_rotate(uint32_t src_bank, uint32_t src_base, uint32_t dst_bank, uint32_t dst_base,
               uint32_t count, uint32_t step, uint32_t freq, uint32_t phase)
{
  AK_SETDESC(0, wl_w0(src_base & 1023u, step, count),
             AK_DESC_W1(0u, 1023u, src_bank, step == 1u ? AK_AM_CIRC : AK_AM_STRIDED, AK_DIR_READ));
  AK_SETDESC(2, wl_w0(dst_base, 1u, count), wl_lin(dst_bank, AK_DIR_WRITE));
  AK_SETPARAM(0, freq);
  AK_SETPARAM(1, phase);
  AK_ISSUE(AK_UNIT_CALU, CALU_ROTATE, 1, 5);
}

void wl_crc(uint32_t bank, uint32_t base, uint32_t bits, uint32_t poly, uint32_t width)
{
  AK_SETDESC(0, wl_w0(base, 1u, (bits + 31u) / 32u), wl_lin(bank, AK_DIR_READ));
  AK_SETPARAM(0, poly);
  AK_SETPARAM(1, (width & 0x3Fu) | (bits << 8));
  AK_ISSUE(AK_UNIT_BIT, BIT_CRC, 0, 1);
}

void wl_dma_out(uint32_t bank, uint32_t base, uint32_t bytes, uint32_t address)
{
  AK_SETDESC(0, wl_w0(base, 1u, (bytes + 3u) / 4u), wl_lin(bank, AK_DIR_READ));
  AK_SETPARAM(0, address);
  AK_SETPARAM(1, bytes);
  AK_ISSUE(AK_UNIT_DMA, DMA_WRITE, 2, 1);
}

/* ============================================================================
 * Packet records
 * ============================================================================ */

void wl_record(uint32_t stream, uint32_t index, uint32_t trig, uint32_t stage, uint32_t rate,
               uint32_t length, uint32_t crc_ok, uint32_t start)
{
  volatile uint32_t *record = (volatile uint32_t *)(uintptr_t)(WL_RECORDS(stream) + 16u * (index % WL_RECORD_MAX));
  uint32_t now;

  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1024" : "=r"(now)); /* cycle CSR 0xC00 */
  record[0] = trig;
  record[1] = stage | (rate << 8) | (crc_ok << 16);
  record[2] = length;
  record[3] = now - start;
}
