/* Testbench memory, channel data and job checks */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ill_pwb_chan.h"
#include "ill_pwb_dpi.h"
#include "ill_pwb_model.h"

#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define TABLE_SIZE 65536u
#define MAX_JOBS 64
#define MAX_TARGETS 4096
#define BEAT_BYTES 16u

typedef struct page {
  uint64_t number;
  uint8_t data[PAGE_BYTES];
  uint8_t before[PAGE_BYTES];
  uint8_t writes[PAGE_BYTES];
  int had_before;
  struct page *next;
} page_t;

typedef struct {
  int used;
  int aborted;
  uint64_t desc_addr;
  pwb_result_t result;
} job_t;

static page_t *table[TABLE_SIZE];
static job_t jobs[MAX_JOBS];

static pwb_chan_t chan;
static pwb_target_t targets[MAX_TARGETS];

/* Pages */

static unsigned slot_of(uint64_t number) {
  return (unsigned)((number * 0x9e3779b97f4a7c15ull) >> 48) & (TABLE_SIZE - 1u);
}

static page_t *find_page(uint64_t addr, int create) {
  uint64_t number = addr >> PAGE_BITS;
  unsigned slot = slot_of(number);
  for (page_t *page = table[slot]; page != NULL; page = page->next) {
    if (page->number == number) {
      return page;
    }
  }
  if (!create) {
    return NULL;
  }
  page_t *page = (page_t *)calloc(1, sizeof(page_t));
  if (page == NULL) {
    fprintf(stderr, "pwb_tb: out of memory for page 0x%llx\n", (unsigned long long)number);
    exit(2);
  }
  page->number = number;
  page->next = table[slot];
  table[slot] = page;
  return page;
}

static uint8_t read8(uint64_t addr) {
  page_t *page = find_page(addr, 0);
  return page == NULL ? 0 : page->data[addr & (PAGE_BYTES - 1u)];
}

static void write8(uint64_t addr, uint8_t value) {
  find_page(addr, 1)->data[addr & (PAGE_BYTES - 1u)] = value;
}

static void memory_read(void *context, uint64_t addr, uint8_t *data, size_t count) {
  (void)context;
  size_t done = 0;
  while (done < count) {
    uint64_t at = addr + done;
    size_t offset = (size_t)(at & (PAGE_BYTES - 1u));
    size_t run = PAGE_BYTES - offset;
    if (run > count - done) {
      run = count - done;
    }
    page_t *page = find_page(at, 0);
    if (page == NULL) {
      memset(data + done, 0, run);
    } else {
      memcpy(data + done, page->data + offset, run);
    }
    done += run;
  }
}

static void memory_write(uint64_t addr, const uint8_t *data, size_t count) {
  size_t done = 0;
  while (done < count) {
    uint64_t at = addr + done;
    size_t offset = (size_t)(at & (PAGE_BYTES - 1u));
    size_t run = PAGE_BYTES - offset;
    if (run > count - done) {
      run = count - done;
    }
    memcpy(find_page(at, 1)->data + offset, data + done, run);
    done += run;
  }
}

void pwb_tb_mem_clear(void) {
  for (unsigned slot = 0; slot < TABLE_SIZE; slot++) {
    page_t *page = table[slot];
    while (page != NULL) {
      page_t *next = page->next;
      free(page);
      page = next;
    }
    table[slot] = NULL;
  }
}

void pwb_tb_mem_read_beat(uint64_t addr, svBitVecVal *data) {
  uint8_t bytes[BEAT_BYTES];
  memory_read(NULL, addr & ~(uint64_t)15, bytes, BEAT_BYTES);
  for (int w = 0; w < 4; w++) {
    data[w] = (svBitVecVal)bytes[4 * w] | (svBitVecVal)bytes[4 * w + 1] << 8 |
              (svBitVecVal)bytes[4 * w + 2] << 16 | (svBitVecVal)bytes[4 * w + 3] << 24;
  }
}

void pwb_tb_mem_write_beat(uint64_t addr, const svBitVecVal *data, const svBitVecVal *strb) {
  uint64_t base = addr & ~(uint64_t)15;
  for (unsigned i = 0; i < BEAT_BYTES; i++) {
    if ((strb[0] >> i) & 1u) {
      page_t *page = find_page(base + i, 1);
      unsigned offset = (unsigned)((base + i) & (PAGE_BYTES - 1u));
      page->data[offset] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
      if (page->writes[offset] < 255) {
        page->writes[offset]++;
      }
    }
  }
}

unsigned int pwb_tb_mem_read32(uint64_t addr) {
  return (unsigned)read8(addr) | (unsigned)read8(addr + 1) << 8 | (unsigned)read8(addr + 2) << 16 |
         (unsigned)read8(addr + 3) << 24;
}

void pwb_tb_mem_write32(uint64_t addr, unsigned int value) {
  for (int b = 0; b < 4; b++) {
    write8(addr + (uint64_t)b, (uint8_t)(value >> (8 * b)));
  }
}

void pwb_tb_mem_fill_random(uint64_t addr, uint64_t bytes, int seed) {
  pwb_rng_t rng;
  pwb_rng_seed(&rng, (uint64_t)(uint32_t)seed * 0x100000001ull + 17u);
  uint64_t word = 0;
  for (uint64_t i = 0; i < bytes; i++) {
    if ((i & 7u) == 0) {
      word = pwb_rng_next(&rng);
    }
    write8(addr + i, (uint8_t)(word >> (8 * (i & 7u))));
  }
}

void pwb_tb_mem_snapshot(void) {
  for (unsigned slot = 0; slot < TABLE_SIZE; slot++) {
    for (page_t *page = table[slot]; page != NULL; page = page->next) {
      memcpy(page->before, page->data, PAGE_BYTES);
      memset(page->writes, 0, PAGE_BYTES);
      page->had_before = 1;
    }
  }
}

/* Channel data */

void pwb_tb_chan_begin(int seed, int pitch16, int samples, int t0) {
  pwb_chan_defaults(&chan);
  chan.seed = (uint64_t)(uint32_t)seed;
  chan.pitch16 = pitch16;
  chan.samples = samples;
  chan.t0 = t0;
  chan.angles = 0;
  chan.targets = targets;
  chan.target_count = 0;
  chan.speckle_count = 0;
}

void pwb_tb_chan_angle(double theta) {
  if (chan.angles < PWB_MAX_ANGLES) {
    chan.theta[chan.angles++] = theta;
  }
}

void pwb_tb_chan_shape(double period, double peak_fraction, double snr_db) {
  chan.period = period;
  chan.peak_fraction = peak_fraction;
  chan.snr_db = snr_db;
}

void pwb_tb_chan_target(double x, double z, double amplitude) {
  if (chan.target_count < MAX_TARGETS) {
    targets[chan.target_count].x = x;
    targets[chan.target_count].z = z;
    targets[chan.target_count].amplitude = amplitude;
    chan.target_count++;
  }
}

void pwb_tb_chan_speckle(int count, double x0, double x1, double z0, double z1) {
  chan.speckle_count = count;
  chan.speckle_x[0] = x0;
  chan.speckle_x[1] = x1;
  chan.speckle_z[0] = z0;
  chan.speckle_z[1] = z1;
}

void pwb_tb_chan_plane(double z, double amplitude) {
  double step = chan.pitch16 / 64.0;
  double span = (PWB_ELEMENTS - 1) * (chan.pitch16 / 16.0);
  for (double x = -span / 4.0; x <= span * 1.25; x += step) {
    pwb_tb_chan_target(x, z, amplitude);
  }
}

int pwb_tb_chan_write(uint64_t base, unsigned int line_stride, unsigned int angle_stride) {
  if (chan.angles == 0) {
    chan.angles = 1;
    chan.theta[0] = 0.0;
  }
  size_t samples = (size_t)chan.samples;
  size_t count = (size_t)chan.angles * PWB_ELEMENTS * samples;
  int16_t *buffer = (int16_t *)calloc(count, sizeof(int16_t));
  if (buffer == NULL) {
    return -1;
  }
  if (pwb_chan_generate(&chan, buffer, samples, (size_t)PWB_ELEMENTS * samples, NULL) != 0) {
    free(buffer);
    return -1;
  }

  /* Store each line; the generator already wrote little-endian bytes */
  for (int a = 0; a < chan.angles; a++) {
    for (int i = 0; i < PWB_ELEMENTS; i++) {
      const int16_t *line = buffer + ((size_t)a * PWB_ELEMENTS + (size_t)i) * samples;
      uint64_t addr = base + (uint64_t)a * angle_stride + (uint64_t)i * line_stride;
      memory_write(addr, (const uint8_t *)line, 2 * samples);
    }
  }
  free(buffer);
  return 0;
}

void pwb_tb_tx_fields(double theta, int pitch16, int q, int x_first16, int *origin, int *row_a,
                      int *col_a) {
  pwb_tx_fields_t fields;
  pwb_chan_tx_fields(theta, pitch16, q, x_first16, &fields);
  *origin = fields.origin;
  *row_a = fields.row;
  *col_a = fields.column;
}

/* Jobs */

static job_t *job_at(int job) {
  if (job < 0 || job >= MAX_JOBS || !jobs[job].used) {
    return NULL;
  }
  return &jobs[job];
}

int pwb_tb_job_add(uint64_t desc_addr) {
  int job = 0;
  while (job < MAX_JOBS && jobs[job].used) {
    job++;
  }
  if (job == MAX_JOBS) {
    return -1;
  }
  uint8_t image[PWB_DESC_BYTES];
  memory_read(NULL, desc_addr, image, PWB_DESC_BYTES);
  pwb_memory_t memory = {memory_read, NULL};
  if (pwb_model_run(image, &memory, 0, &jobs[job].result) < 0) {
    return -1;
  }
  jobs[job].used = 1;
  jobs[job].aborted = 0;
  jobs[job].desc_addr = desc_addr;
  return job;
}

int pwb_tb_job_code(int job) {
  job_t *j = job_at(job);
  return j == NULL ? -1 : j->result.code;
}

unsigned int pwb_tb_job_tag(int job) {
  job_t *j = job_at(job);
  return j == NULL ? 0u : j->result.tag;
}

int pwb_tb_job_saturated(int job) {
  job_t *j = job_at(job);
  return j == NULL ? -1 : (int)j->result.saturated;
}

int pwb_tb_job_bands(int job) {
  job_t *j = job_at(job);
  return j == NULL ? -1 : j->result.plan.count;
}

int pwb_tb_job_band_rows(int job, int band) {
  job_t *j = job_at(job);
  if (j == NULL || band < 0 || band >= j->result.plan.count) {
    return -1;
  }
  return j->result.plan.band[band].rows;
}

int pwb_tb_job_band_row0(int job, int band) {
  job_t *j = job_at(job);
  if (j == NULL || band < 0 || band >= j->result.plan.count) {
    return -1;
  }
  return j->result.plan.band[band].row0;
}

int64_t pwb_tb_job_band_klo(int job, int band, int angle) {
  job_t *j = job_at(job);
  if (j == NULL || band < 0 || band >= j->result.plan.count || angle < 0 ||
      angle >= j->result.desc.angles) {
    return 0;
  }
  return j->result.plan.band[band].klo[angle];
}

int pwb_tb_job_passes(int job) {
  job_t *j = job_at(job);
  return j == NULL ? -1 : j->result.plan.passes;
}

int pwb_tb_job_pixel(int job, int column, int row) {
  job_t *j = job_at(job);
  if (j == NULL || j->result.out == NULL || column < 0 || column >= j->result.desc.columns ||
      row < 0 || row >= j->result.desc.rows) {
    return 0;
  }
  return j->result.out[(size_t)column * (size_t)j->result.desc.rows + (size_t)row];
}

void pwb_tb_job_abort(int job) {
  job_t *j = job_at(job);
  if (j != NULL) {
    j->aborted = 1;
  }
}

void pwb_tb_job_clear(void) {
  for (int job = 0; job < MAX_JOBS; job++) {
    if (jobs[job].used) {
      pwb_result_free(&jobs[job].result);
      jobs[job].used = 0;
    }
  }
}

/* Beats holding samples k_start to k_end of one channel of one band and angle */
static int in_fill(const job_t *j, uint64_t first, uint64_t last) {
  const pwb_desc_t *d = &j->result.desc;
  for (int b = 0; b < j->result.plan.count; b++) {
    const pwb_band_t *band = &j->result.plan.band[b];
    for (int a = 0; a < d->angles; a++) {
      if (band->k_end[a] < band->k_start[a]) {
        continue;
      }
      uint64_t angle_base = d->ch_base + (uint64_t)a * d->ch_angle_stride;
      uint64_t low = angle_base + 2u * (uint64_t)band->k_start[a];
      uint64_t high = angle_base + 2u * (uint64_t)band->k_end[a] + 1u;
      if ((first | 15u) < low) {
        continue;
      }
      uint64_t stride = d->ch_line_stride;
      uint64_t i_high = stride == 0 ? 0 : ((first | 15u) - low) / stride;
      if (i_high > PWB_CHANNELS - 1) {
        i_high = PWB_CHANNELS - 1;
      }
      for (uint64_t i = i_high + 1; i-- > 0;) {
        uint64_t line_low = (low + i * stride) & ~(uint64_t)15;
        uint64_t line_high = (high + i * stride) | 15u;
        if (first >= line_low && last <= line_high) {
          return 1;
        }
        if (stride == 0 || line_high < first) {
          break;
        }
      }
    }
  }
  return 0;
}

int pwb_tb_read_check(uint64_t addr, int beats) {
  uint64_t first = addr;
  uint64_t last = addr + (uint64_t)beats * BEAT_BYTES - 1u;
  for (int job = 0; job < MAX_JOBS; job++) {
    const job_t *j = &jobs[job];
    if (j->used && first >= j->desc_addr && last <= j->desc_addr + PWB_DESC_BYTES - 1u) {
      return 1;
    }
  }
  for (int job = 0; job < MAX_JOBS; job++) {
    const job_t *j = &jobs[job];
    if (j->used && j->result.code == PWB_CODE_DONE && in_fill(j, first, last)) {
      return 0;
    }
  }
  return -1;
}

/* Output pixel byte of a kept legal job at addr: job index, or -1 */
static int owner_of(uint64_t addr, int *expected) {
  for (int job = 0; job < MAX_JOBS; job++) {
    const job_t *j = &jobs[job];
    if (!j->used || j->result.code != PWB_CODE_DONE) {
      continue;
    }
    int value = pwb_result_byte(&j->result, addr);
    if (value >= 0) {
      *expected = value;
      return job;
    }
  }
  return -1;
}

int pwb_tb_check_memory(int limit) {
  long mismatches = 0;

  /* Output bytes: written once, each with the model's value */
  for (int job = 0; job < MAX_JOBS; job++) {
    const job_t *j = &jobs[job];
    if (!j->used || j->result.code != PWB_CODE_DONE) {
      continue;
    }
    const pwb_desc_t *d = &j->result.desc;
    for (int c = 0; c < d->columns; c++) {
      for (int r = 0; r < 2 * d->rows; r++) {
        uint64_t addr = d->out_base + (uint64_t)c * d->out_stride + (uint64_t)r;
        int expected = pwb_result_byte(&j->result, addr);
        page_t *page = find_page(addr, 0);
        unsigned offset = (unsigned)(addr & (PAGE_BYTES - 1u));
        int writes = page == NULL ? 0 : page->writes[offset];
        int got = page == NULL ? 0 : page->data[offset];
        int bad = j->aborted ? (writes > 1 || (writes == 1 && got != expected))
                             : (writes != 1 || got != expected);
        if (bad) {
          if (mismatches < limit) {
            printf("mismatch: job %d tag 0x%08x pixel (%d, %d) byte 0x%010llx expected 0x%02x got "
                   "0x%02x written %d times\n",
                   job, j->result.tag, c, d->first_row + r / 2, (unsigned long long)addr, expected,
                   got, writes);
          }
          mismatches++;
        }
      }
    }
  }

  /* Every other byte: not written and unchanged */
  for (unsigned slot = 0; slot < TABLE_SIZE; slot++) {
    for (page_t *page = table[slot]; page != NULL; page = page->next) {
      for (unsigned offset = 0; offset < PAGE_BYTES; offset++) {
        uint8_t before = page->had_before ? page->before[offset] : 0;
        if (page->writes[offset] == 0 && page->data[offset] == before) {
          continue;
        }
        uint64_t addr = (page->number << PAGE_BITS) | offset;
        int expected;
        int job = owner_of(addr, &expected);
        if (job >= 0) {
          continue;
        }
        if (mismatches < limit) {
          printf("mismatch: byte 0x%010llx outside every output line changed from 0x%02x to 0x%02x, "
                 "written %d times\n",
                 (unsigned long long)addr, before, page->data[offset], page->writes[offset]);
        }
        mismatches++;
      }
    }
  }
  fflush(stdout);
  return mismatches > 0x7fffffff ? 0x7fffffff : (int)mismatches;
}
