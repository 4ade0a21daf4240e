/* =============================================================================
 * fft_bank.c : transform a block written by the host on CMAC0
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

#define DATA_BANK  2u
#define WORK_BANK  3u
#define FFT_N      256u
#define FFT_STAGES 4u
#define OP_FFT     1
#define FFT_PARAM  (0x2u | 0x8u) /* 256 points, forward, headroom pass */

int main(void)
{
  uint32_t status;

  ak_claim(DATA_BANK);
  ak_claim(WORK_BANK);

  /* The testbench writes the input block, then posts SW */
  AK_MBOX_START = 0u;
  AK_MBOX_STATE = AK_ST_READY;
  ak_wait(AK_EV_SW);

  AK_SETDESC(0, AK_DESC_W0(0u, 0u, FFT_N),
             AK_DESC_W1(0u, FFT_N - 1u, DATA_BANK, AK_AM_LINEAR, AK_DIR_READ));
  AK_SETDESC(1, AK_DESC_W0(0u, AK_FFT_STEP(FFT_STAGES, 0u, 0u), FFT_N),
             AK_DESC_W1(0u, FFT_N - 1u, WORK_BANK, AK_AM_FFT, AK_DIR_WRITE));
  AK_SETPARAM(0, FFT_PARAM);
  AK_ISSUE(AK_UNIT_CMAC0, OP_FFT, 0, 3);
  ak_vwait(1u << AK_UNIT_CMAC0);

  status = AK_VRES(0, 0, 0);
  AK_MBOX_RES0 = AK_VRES(0, 1, 0);
  AK_MBOX_RES1 = AK_VRES(0, 2, 1);
  AK_MBOX_STATUS = status;
  AK_MBOX_DROP = 0u;
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
