/* =============================================================================
 * crc.c : compiled C workload (CRC, sort and matrix product)
 * ============================================================================= */

#include <stdint.h>

extern volatile uint32_t tohost;

static uint32_t crc32(const uint8_t *data, int length) {
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1));
  }
  return ~crc;
}

static void sort(int32_t *values, int length) {
  for (int i = 1; i < length; ++i) {
    int32_t key = values[i];
    int j = i - 1;
    while (j >= 0 && values[j] > key) {
      values[j + 1] = values[j];
      --j;
    }
    values[j + 1] = key;
  }
}

static int32_t values[24];
static uint8_t bytes[64];
static int16_t matrix[4][4];
static int32_t product[4][4];
uint32_t result[4];

void main_c(void) {
  uint32_t seed = 12345;
  for (int i = 0; i < 24; ++i) {
    seed = seed * 1103515245u + 12345u;
    values[i] = (int32_t)seed >> 7;
  }
  for (int i = 0; i < 64; ++i) bytes[i] = (uint8_t)(i * 37 + 11);
  for (int r = 0; r < 4; ++r)
    for (int c = 0; c < 4; ++c) matrix[r][c] = (int16_t)(r * 7 - c * 13 + 3);

  sort(values, 24);
  for (int r = 0; r < 4; ++r)
    for (int c = 0; c < 4; ++c) {
      int32_t sum = 0;
      for (int k = 0; k < 4; ++k) sum += matrix[r][k] * matrix[k][c];
      product[r][c] = sum / (c + 1) % 1000;
    }

  result[0] = crc32(bytes, 64);
  result[1] = (uint32_t)values[0] ^ (uint32_t)values[23];
  result[2] = (uint32_t)product[3][3] + (uint32_t)product[1][2];
  result[3] = (uint32_t)(values[11] / 97) + (uint32_t)(values[12] % 101);
  tohost = 1;
  for (;;) {
  }
}
