/* =============================================================================
 * sched.c : scheduler test task, one behaviour per context region
 * ============================================================================= */

#include <stdint.h>

#include "ak_fw.h"

static inline uint32_t hart_id(void)
{
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -236" : "=r"(value));
  return value;
}

/* csrr of time (0xC01) */
static inline uint32_t time_now(void)
{
  uint32_t value;
  __asm__ volatile(".insn i 0x73, 2, %0, x0, -1023" : "=r"(value));
  return value;
}

int main(void)
{
  volatile uint32_t *region = (volatile uint32_t *)(uintptr_t)AK_SCHED_REGION(hart_id());
  volatile uint32_t *log = (volatile uint32_t *)(uintptr_t)AK_SCHED_LOG;
  uint32_t flags = region[AK_SCHED_FLAGS];

  region[AK_SCHED_STATE] = AK_ST_READY;
  if (region[AK_SCHED_START]) ak_wait(region[AK_SCHED_START]);

  for (uint32_t n = 0u; n < region[AK_SCHED_COUNT]; n++) {
    if (flags & AK_SCHED_FLAG_LOG) {
      uint32_t index = log[0];
      log[1u + index] = hart_id();
      log[0] = index + 1u;
    }
    if (region[AK_SCHED_MASK]) ak_wait(region[AK_SCHED_MASK]);
    if (n < AK_SCHED_STAMPS) region[AK_SCHED_STAMP + n] = time_now();
    if (flags & AK_SCHED_FLAG_POST) ak_post(region[AK_SCHED_TARGET]);
    region[AK_SCHED_DONE] = n + 1u;
    if (!(flags & AK_SCHED_FLAG_NO_YIELD)) ak_yield();
  }

  region[AK_SCHED_STATE] = AK_ST_DONE;
  return 0;
}
