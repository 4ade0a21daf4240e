/* =============================================================================
 * wl_fw.h : receive-program job helpers and shared layout
 * ============================================================================= */

#ifndef WL_FW_H
#define WL_FW_H

#include <stdint.h>

#include "ak_fw.h"

/* ============================================================================
 * Groups, contexts and banks
 * ============================================================================ */

#define WL_GROUP_OFDM     1u
#define WL_GROUP_NB       2u
#define WL_CTX_OFDM       0u      /* front: rotation to demapping */
#define WL_CTX_OFDM_BACK  1u      /* back: deinterleaving to DMA */
#define WL_CTX_NB         4u

#define WL_CHAN_OFDM      0u
#define WL_CHAN_NB        1u

/* Rings 0 to 3 belong to channel 0 (ports 0 to 3), ring 4 to channel 1 */
#define WL_RING(a)        (a)
#define WL_RING_NB        4u

/* OFDM work banks: FFT input and work per cluster, channel, combining,
 * LLRs, and tables with the packet's bits */
#define WL_B_FFT0         5u
#define WL_B_WORK0        6u
#define WL_B_FFT1         7u
#define WL_B_WORK1        8u
#define WL_B_CHAN         9u
#define WL_B_COMB         10u
#define WL_B_LLR          11u
#define WL_B_BACK         12u
#define WL_B_TABLE        13u

/* Narrowband work banks: samples and symbols, LLRs and bits */
#define WL_B_NB_SYM       14u
#define WL_B_NB_BITS      15u

/* System memory for received payloads, one area a stream */
#define WL_SYS_OFDM       0x40000000u
#define WL_SYS_NB         0x40100000u
#define WL_SYS_SLOT       0x2000u

/* ============================================================================
 * Job operations
 * ============================================================================ */

/* CMAC operations and parameter word 0 (ak_cmac unit document, 5.1) */
#define CMAC_FFT          1
#define CMAC_DOT          2
#define CMAC_CORR         3
#define CMAC_VMUL         4
#define CMAC_FFT_256      0x2u
#define CMAC_FFT_256_SCAN (0x2u | 0x8u)
#define CMAC_SHIFT(k)     ((k) & 0x1Fu)
#define CMAC_CONJ         (1u << 5)

/* CALU operations and parameters (ak_calu unit document, 5) */
#define CALU_ADD          1
#define CALU_SUB          2
#define CALU_COPY         3
#define CALU_MAG2         4
#define CALU_MAX          5
#define CALU_ROT          6
#define CALU_CORDIC       7
#define CALU_DEMAP        8
#define CALU_K(k)         (((k) & 0x1Fu) << 8)
#define CALU_WEIGHT       (1u << 3)
#define CALU_MOD_BPSK     0u
#define CALU_MOD_QPSK     1u
#define CALU_MOD_QAM16    2u
#define CALU_MOD_QAM64    3u

/* VIT DECODE parameters (ak_vit unit document, 4.2) */
#define VIT_DECODE        1
#define VIT_POLY_133_171  (0x5Bu | (0x79u << 8))
#define VIT_FIRST         (1u << 16)
#define VIT_LAST          (1u << 17)
#define VIT_CONT          (1u << 18)
#define VIT_TRUNC         (1u << 19)
#define VIT_PUNCT_12      (0x01u | (0x01u << 8) | (0u << 16))
#define VIT_PUNCT_23      (0x03u | (0x01u << 8) | (1u << 16))
#define VIT_PUNCT_34      (0x03u | (0x05u << 8) | (2u << 16))

/* BIT operations and parameters (ak_bit unit document, 4) */
#define BIT_DEINT_RC      1
#define BIT_DESCRAMBLE    3
#define BIT_CRC           4
#define BIT_RECOVER       (1u << 16)
#define BIT_POLY_X7_X4    0x48u
#define BIT_CRC_REFIN     (1u << 22)
#define BIT_CRC_REFOUT    (1u << 23)

/* DMA MOVE (ak_dma unit document, 3.1) */
#define DMA_MOVE          0

/* ============================================================================
 * Descriptors and issue
 * ============================================================================ */

static inline uint32_t wl_w0(uint32_t base, uint32_t step, uint32_t count)
{
  return AK_DESC_W0(base, step, count);
}

static inline uint32_t wl_lin(uint32_t bank, uint32_t dir)
{
  return AK_DESC_W1(0u, 1023u, bank, AK_AM_LINEAR, dir);
}

/* Read the ring at any index: circular over the whole bank */
static inline uint32_t wl_ring(uint32_t bank)
{
  return AK_DESC_W1(0u, 1023u, bank, AK_AM_CIRC, AK_DIR_READ);
}

/* Result word w (0 or 1) of a slot */
#define WL_RES(slot, w)   ((int32_t)AK_VRES(slot, (w) + 1, 0))

/* ============================================================================
 * Shared helpers (wl_common.c)
 * ============================================================================ */

int32_t  wl_atan2(int32_t y, int32_t x);          /* angle, 2^32 a turn */
uint32_t wl_magnitude(int32_t re, int32_t im);
uint32_t wl_log2(uint32_t value);
uint32_t wl_ring_wait(uint32_t chan, uint32_t first, uint32_t count, uint32_t event);
void     wl_dot_ring(uint32_t unit, uint32_t ring, uint32_t first, uint32_t delay, uint32_t copy_bank,
                     uint32_t count, uint32_t shift, int32_t *re, int32_t *im);
void     wl_rot_ring(uint32_t ring, uint32_t first, uint32_t step, uint32_t dst_bank, uint32_t dst_base,
                     uint32_t count, uint32_t freq, uint32_t phase, uint32_t slot);
uint32_t wl_crc_check(uint32_t bank, uint32_t base, uint32_t bits, uint32_t width, uint32_t poly,
                      uint32_t init, uint32_t xorout);
uint32_t wl_dma_out(uint32_t bank, uint32_t base, uint32_t bytes, uint32_t address);

/* Packet records for the workload run, 24 a stream, four words each: trigger
 * index, stage with rate and CRC verdict, length, cycles from detect */
#define WL_RECORDS(stream) (0x11C00u + 0x180u * (stream))
#define WL_RECORD_MAX      24u
#define WL_STAGE_DETECT    1u
#define WL_STAGE_SYNC      2u
#define WL_STAGE_HEADER    3u
#define WL_STAGE_DATA      4u
#define WL_STAGE_DONE      5u
#define WL_STAGE_REJECT    6u
#define WL_STAGE_OVERFLOW  7u

void wl_record(uint32_t stream, uint32_t index, uint32_t trig, uint32_t stage, uint32_t rate,
               uint32_t length, uint32_t crc_ok, uint32_t start);

/* Smallest slack of each kind of deadline, two words a kind: the smallest
 * slack (signed) and the number of deadlines met. The watchdog checks only
 * the deadline armed last, so a packet end that a following detect has
 * replaced is checked here alone. The deadline that a detect arms is not
 * measured, because its time is not known to the program. */
#define WL_SLACKS          0x11F80u
#define WL_KIND_HEADER     0u      /* OFDM header decoded */
#define WL_KIND_SYMBOL     1u      /* OFDM data symbol demapped */
#define WL_KIND_PACKET     2u      /* OFDM payload delivered */
#define WL_KIND_NB_HEADER  3u      /* narrowband header decoded */
#define WL_KIND_NB_BURST   4u      /* narrowband payload delivered */
#define WL_KINDS           5u

uint32_t wl_now(void);
void     wl_slack_clear(uint32_t first, uint32_t last);
void     wl_slack(uint32_t kind, uint32_t deadline);
uint32_t wl_rearm(uint32_t cycles);

#endif /* WL_FW_H */
