/* Sparse byte memory */
#ifndef ILL_STE_MEM_H
#define ILL_STE_MEM_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Unwritten bytes read as this value */
#define STE_MEM_FILL 0x00u

void ste_mem_clear(void);
uint8_t ste_mem_read8(uint64_t addr);
void ste_mem_write8(uint64_t addr, uint8_t value);
void ste_mem_read_bytes(uint64_t addr, uint8_t *data, size_t count);
void ste_mem_write_bytes(uint64_t addr, const uint8_t *data, size_t count);

/* Little-endian 64-bit access, any alignment */
uint64_t ste_mem_read64(uint64_t addr);
void ste_mem_write64(uint64_t addr, uint64_t value);

/* Pages allocated so far (4 KB each) */
size_t ste_mem_pages(void);

#ifdef __cplusplus
}
#endif

#endif
