/* DPI-C entry points */
#include "ill_ste_dpi.h"

/* Beats are 16 bytes, byte 0 in bits 7:0 of word 0 */
void ste_mem_read_beat(uint64_t addr, svBitVecVal *data) {
  uint8_t bytes[16];
  ste_mem_read_bytes(addr & ~(uint64_t)15, bytes, 16);
  for (int w = 0; w < 4; w++) {
    data[w] = (svBitVecVal)bytes[4 * w] | (svBitVecVal)bytes[4 * w + 1] << 8 |
              (svBitVecVal)bytes[4 * w + 2] << 16 | (svBitVecVal)bytes[4 * w + 3] << 24;
  }
}

void ste_mem_write_beat(uint64_t addr, const svBitVecVal *data, const svBitVecVal *strb) {
  uint64_t base = addr & ~(uint64_t)15;
  for (int i = 0; i < 16; i++) {
    if ((strb[0] >> i) & 1u) {
      ste_mem_write8(base + (uint64_t)i, (uint8_t)(data[i / 4] >> (8 * (i % 4))));
    }
  }
}
