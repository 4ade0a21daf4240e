/* =============================================================================
 * cap_trig.c : capture triggers and search points stored by the controller
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

/* The host sets up channel 0 (port 0 into bank 0, packet group 1) and
 * presents a sample at every edge. Each round triggers the channel with a
 * store to CAP_TRIG, reads the trigger index and the history base back, sets
 * a search point a few samples ahead of the write index and gives the ring
 * back. The indexes go to the log for the host. */
#define CHAN      0u
#define RING_BANK 0u
#define ROUNDS    6u
#define LOG       ((volatile uint32_t *)0x11F40u)

int main(void)
{
  uint32_t wr;

  AK_MBOX_STATE = AK_ST_READY;
  for (uint32_t round = 0u; round < ROUNDS; round++) {
    while ((AK_CAP_STAT(CHAN) & 7u) != AK_CAP_STATE_ARMED) {
    }
    while (AK_CAP_FILL(CHAN) < 64u) {
    }
    AK_CAP_TRIG(CHAN) = 1u;
    ak_wait(AK_EV_DETECT0);
    LOG[3u * round] = AK_CAP_TRIGIDX(CHAN);
    LOG[3u * round + 1u] = AK_CAP_REL(CHAN);
    wr = AK_CAP_WRIDX(CHAN);
    AK_CAP_TRIG(CHAN) = 2u | ((wr + round) & 0xFFFFu) << 16;
    LOG[3u * round + 2u] = AK_CAP_STAT(CHAN);
    ak_release(RING_BANK);
  }
  AK_MBOX_STATE = AK_ST_DONE;
  return 0;
}
