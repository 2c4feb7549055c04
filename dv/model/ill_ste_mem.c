/* Sparse byte memory */
#include "ill_ste_mem.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PAGE_BITS 12
#define PAGE_SIZE (1u << PAGE_BITS)
#define PAGE_MASK ((uint64_t)PAGE_SIZE - 1)

typedef struct {
  uint64_t number;
  uint8_t *data;
} page_slot_t;

static page_slot_t *slots;
static size_t slot_count;
static size_t used_count;

static size_t page_hash(uint64_t number) {
  number ^= number >> 33;
  number *= 0xff51afd7ed558ccdull;
  number ^= number >> 33;
  return (size_t)number;
}

static page_slot_t *find_slot(uint64_t number) {
  size_t mask = slot_count - 1;
  size_t i = page_hash(number) & mask;
  while (slots[i].data != NULL && slots[i].number != number) {
    i = (i + 1) & mask;
  }
  return &slots[i];
}

static void grow(void) {
  page_slot_t *old = slots;
  size_t old_count = slot_count;
  slot_count = old_count ? old_count * 2 : 1024;
  slots = (page_slot_t *)calloc(slot_count, sizeof(*slots));
  if (slots == NULL) {
    fprintf(stderr, "ste_mem: out of memory\n");
    exit(2);
  }
  for (size_t i = 0; i < old_count; i++) {
    if (old[i].data != NULL) {
      *find_slot(old[i].number) = old[i];
    }
  }
  free(old);
}

/* Look up a page, allocating it when asked */
static uint8_t *page(uint64_t addr, int allocate) {
  uint64_t number = addr >> PAGE_BITS;
  if (slot_count == 0) {
    if (!allocate) {
      return NULL;
    }
    grow();
  }
  page_slot_t *slot = find_slot(number);
  if (slot->data != NULL || !allocate) {
    return slot->data;
  }

  /* Keep the load below one half */
  if (2 * (used_count + 1) > slot_count) {
    grow();
    slot = find_slot(number);
  }
  slot->number = number;
  slot->data = (uint8_t *)malloc(PAGE_SIZE);
  if (slot->data == NULL) {
    fprintf(stderr, "ste_mem: out of memory\n");
    exit(2);
  }
  memset(slot->data, STE_MEM_FILL, PAGE_SIZE);
  used_count++;
  return slot->data;
}

void ste_mem_clear(void) {
  for (size_t i = 0; i < slot_count; i++) {
    free(slots[i].data);
  }
  free(slots);
  slots = NULL;
  slot_count = 0;
  used_count = 0;
}

size_t ste_mem_pages(void) { return used_count; }

uint8_t ste_mem_read8(uint64_t addr) {
  const uint8_t *data = page(addr, 0);
  return data ? data[addr & PAGE_MASK] : STE_MEM_FILL;
}

void ste_mem_write8(uint64_t addr, uint8_t value) { page(addr, 1)[addr & PAGE_MASK] = value; }

void ste_mem_read_bytes(uint64_t addr, uint8_t *data, size_t count) {
  while (count > 0) {
    size_t offset = (size_t)(addr & PAGE_MASK);
    size_t chunk = PAGE_SIZE - offset;
    if (chunk > count) {
      chunk = count;
    }
    const uint8_t *source = page(addr, 0);
    if (source) {
      memcpy(data, source + offset, chunk);
    } else {
      memset(data, STE_MEM_FILL, chunk);
    }
    addr += chunk;
    data += chunk;
    count -= chunk;
  }
}

void ste_mem_write_bytes(uint64_t addr, const uint8_t *data, size_t count) {
  while (count > 0) {
    size_t offset = (size_t)(addr & PAGE_MASK);
    size_t chunk = PAGE_SIZE - offset;
    if (chunk > count) {
      chunk = count;
    }
    memcpy(page(addr, 1) + offset, data, chunk);
    addr += chunk;
    data += chunk;
    count -= chunk;
  }
}

uint64_t ste_mem_read64(uint64_t addr) {
  uint8_t bytes[8];
  uint64_t value = 0;
  ste_mem_read_bytes(addr, bytes, 8);
  for (int i = 7; i >= 0; i--) {
    value = (value << 8) | bytes[i];
  }
  return value;
}

void ste_mem_write64(uint64_t addr, uint64_t value) {
  uint8_t bytes[8];
  for (int i = 0; i < 8; i++) {
    bytes[i] = (uint8_t)(value >> (8 * i));
  }
  ste_mem_write_bytes(addr, bytes, 8);
}
