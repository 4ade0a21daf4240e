/* =============================================================================
 * wl_main.c : receive program entry by context
 * ============================================================================= */

#include <stdint.h>

#include "wl_fw.h"

void wl_ofdm_task(void);
void wl_ofdm_back_task(void);
void wl_nb_task(void);

int main(void)
{
  uint32_t context;

  __asm__ volatile(".insn i 0x73, 2, %0, x0, -236" : "=r"(context)); /* mhartid 0xF14 */
  if (context == WL_CTX_OFDM) {
    wl_ofdm_task();
  } else if (context == WL_CTX_OFDM_BACK) {
    wl_ofdm_back_task();
  } else if (context == WL_CTX_NB) {
    wl_nb_task();
  }
  return 0;
}
