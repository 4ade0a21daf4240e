/* =============================================================================
 * fft_capture.c : transform a captured block on CMAC0
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

/* The host configures capture channel 0 (port 0 into bank 0, packet group 1,
 * no history, watermark 512) and triggers it through CAP_TRIG. */
#define CHAN       0u
#define RING_BANK  0u
#define WORK_BANK  1u
#define FFT_N      256u
#define FFT_STAGES 4u
#define OP_FFT     1
#define FFT_PARAM  (0x2u | 0x8u) /* 256 points, forward, headroom pass */

int main(void)
{
  uint32_t trig;
  uint32_t word;
  uint32_t status;

  ak_claim(WORK_BANK);

  /* First aligned block after the trigger; the watermark covers it */
  ak_wait(AK_EV_DETECT0);
  trig = AK_CAP_TRIGIDX(CHAN) & 0xFFFFu;
  ak_wait(AK_EV_WMARK0);
  word = ((trig + FFT_N - 1u) & ~(FFT_N - 1u)) & 1023u;

  /* The testbench reads the input block, then posts SW */
  AK_MBOX_TRIG = trig;
  AK_MBOX_START = word;
  AK_MBOX_STATE = AK_ST_READY;
  ak_wait(AK_EV_SW);

  /* In place on the ring bank, the work bank holding alternate stages */
  AK_SETDESC(0, AK_DESC_W0(word, 0u, FFT_N),
             AK_DESC_W1(word, word + FFT_N - 1u, RING_BANK, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(0u, AK_FFT_STEP(FFT_STAGES, 0u, 0u), FFT_N),
             AK_DESC_W1(0u, FFT_N - 1u, WORK_BANK, AK_AM_FFT, AK_DIR_WRITE));
  AK_SETPARAM(0, FFT_PARAM);
  AK_ISSUE(AK_UNIT_CMAC0, OP_FFT, 0, 3);
  ak_vwait(1u << AK_UNIT_CMAC0);

  status = AK_VRES(0, 0, 0);
  AK_MBOX_RES0 = AK_VRES(0, 1, 0);
  AK_MBOX_RES1 = AK_VRES(0, 2, 1);
  AK_MBOX_STATUS = status;
  AK_MBOX_DROP = AK_CAP_DROP(CHAN);
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
