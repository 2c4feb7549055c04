/* Beamformer transaction-level model */
#include "ill_pwb_model.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define ADDRESS_LIMIT ((1ull << 40) - 1)
#define ROW_A_MAX (32 << 16)
#define OUT_MAX 32767
#define OUT_MIN (-32768)

/* Floor division by 2^bits */
static int64_t asr(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value - 1) >> bits) - 1;
}

static int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) {
    quotient--;
  }
  return quotient;
}

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

void pwb_flat_read(void *context, uint64_t addr, uint8_t *data, size_t count) {
  const pwb_flat_t *flat = (const pwb_flat_t *)context;
  for (size_t i = 0; i < count; i++) {
    uint64_t at = addr + i;
    data[i] = at >= flat->base && at - flat->base < flat->size ? flat->data[at - flat->base] : 0;
  }
}

static uint32_t read32(const uint8_t *image, unsigned offset) {
  return (uint32_t)image[offset] | (uint32_t)image[offset + 1] << 8 |
         (uint32_t)image[offset + 2] << 16 | (uint32_t)image[offset + 3] << 24;
}

static void write32(uint8_t *image, unsigned offset, uint32_t value) {
  for (int b = 0; b < 4; b++) {
    image[offset + (unsigned)b] = (uint8_t)(value >> (8 * b));
  }
}

void pwb_desc_decode(const uint8_t image[PWB_DESC_BYTES], pwb_desc_t *d) {
  memset(d, 0, sizeof(*d));
  d->tag = read32(image, 0x000);

  uint32_t mode = read32(image, 0x004);
  d->angles = (int)(mode & 0x1Fu);
  d->q = (mode >> 8) & 1u ? 2 : 1;
  d->shift = (int)((mode >> 16) & 0xFu);

  d->ch_base = (uint64_t)read32(image, 0x008) | (uint64_t)(read32(image, 0x00C) & 0xFFu) << 32;
  d->ch_line_stride = read32(image, 0x010) & 0xFFFFFFu;
  d->ch_angle_stride = read32(image, 0x014);
  d->samples = (int)(read32(image, 0x018) & 0x3FFFu);
  d->t0 = (int)(read32(image, 0x01C) & 0xFFFFFu);
  d->pitch16 = (int)(read32(image, 0x020) & 0x7Fu);
  d->x_first16 = (int)(read32(image, 0x024) & 0x3FFFu);
  d->columns = (int)(read32(image, 0x028) & 0x1FFu);

  uint32_t rows = read32(image, 0x02C);
  d->first_row = (int)(rows & 0x1FFFu);
  d->rows = (int)((rows >> 16) & 0x1FFFu);

  uint32_t aperture = read32(image, 0x030);
  d->fnum16 = (int)(aperture & 0x7Fu);
  d->amin = (int)((aperture >> 16) & 0x7Fu);

  d->out_base = (uint64_t)read32(image, 0x040) | (uint64_t)(read32(image, 0x044) & 0xFFu) << 32;
  d->out_stride = read32(image, 0x048) & 0xFFFFFFu;
  memcpy(d->apod, image + 0x060, PWB_APOD_ENTRIES);

  for (int a = 0; a < PWB_ANGLES_MAX; a++) {
    unsigned base = 0x080u + 16u * (unsigned)a;
    d->origin[a] = (int32_t)read32(image, base);
    d->row_a[a] = (int32_t)read32(image, base + 4);
    d->col_a[a] = (int32_t)read32(image, base + 8);
  }
}

void pwb_desc_encode(const pwb_desc_t *d, uint8_t image[PWB_DESC_BYTES]) {
  memset(image, 0, PWB_DESC_BYTES);
  write32(image, 0x000, d->tag);
  write32(image, 0x004,
          ((uint32_t)d->angles & 0x1Fu) | (d->q == 2 ? 1u << 8 : 0u) |
              ((uint32_t)d->shift & 0xFu) << 16);
  write32(image, 0x008, (uint32_t)d->ch_base);
  write32(image, 0x00C, (uint32_t)(d->ch_base >> 32) & 0xFFu);
  write32(image, 0x010, d->ch_line_stride & 0xFFFFFFu);
  write32(image, 0x014, d->ch_angle_stride);
  write32(image, 0x018, (uint32_t)d->samples & 0x3FFFu);
  write32(image, 0x01C, (uint32_t)d->t0 & 0xFFFFFu);
  write32(image, 0x020, (uint32_t)d->pitch16 & 0x7Fu);
  write32(image, 0x024, (uint32_t)d->x_first16 & 0x3FFFu);
  write32(image, 0x028, (uint32_t)d->columns & 0x1FFu);
  write32(image, 0x02C, ((uint32_t)d->first_row & 0x1FFFu) | ((uint32_t)d->rows & 0x1FFFu) << 16);
  write32(image, 0x030, ((uint32_t)d->fnum16 & 0x7Fu) | ((uint32_t)d->amin & 0x7Fu) << 16);
  write32(image, 0x040, (uint32_t)d->out_base);
  write32(image, 0x044, (uint32_t)(d->out_base >> 32) & 0xFFu);
  write32(image, 0x048, d->out_stride & 0xFFFFFFu);
  memcpy(image + 0x060, d->apod, PWB_APOD_ENTRIES);
  for (int a = 0; a < PWB_ANGLES_MAX; a++) {
    unsigned base = 0x080u + 16u * (unsigned)a;
    write32(image, base, (uint32_t)d->origin[a]);
    write32(image, base + 4, (uint32_t)d->row_a[a]);
    write32(image, base + 8, (uint32_t)d->col_a[a]);
  }
}

int64_t pwb_tx(const pwb_desc_t *d, int angle, int row, int column) {
  return (int64_t)d->origin[angle] * 256 + (int64_t)row * d->row_a[angle] +
         (int64_t)column * d->col_a[angle];
}

int64_t pwb_txr(const pwb_desc_t *d, int angle, int row, int column) {
  return asr(pwb_tx(d, angle, row, column) + (1 << 15), 16);
}

/* Round half up of the root: r^2 - r < N <= r^2 + r */
int64_t pwb_rx(int row, int64_t d16) {
  uint64_t radicand = 64u * (uint64_t)row * (uint64_t)row + (uint64_t)(d16 * d16);
  if (radicand == 0) {
    return 0;
  }
  uint64_t root = (uint64_t)floor(sqrt((double)radicand) + 0.5);
  while (root * root + root < radicand) {
    root++;
  }
  while (root > 0 && root * root - root >= radicand) {
    root--;
  }
  return (int64_t)root;
}

/* Round half up of 4 sqrt(N): (2m - 1)^2 <= 64 N < (2m + 1)^2 */
int64_t pwb_rx64(int row, int64_t d16) {
  uint64_t radicand = 64u * (uint64_t)row * (uint64_t)row + (uint64_t)(d16 * d16);
  uint64_t scaled = 64u * radicand;
  uint64_t m = (uint64_t)floor(4.0 * sqrt((double)radicand) + 0.5);
  while ((2 * m + 1) * (2 * m + 1) <= scaled) {
    m++;
  }
  while (m > 0 && (2 * m - 1) * (2 * m - 1) > scaled) {
    m--;
  }
  return (int64_t)m;
}

int64_t pwb_x16(const pwb_desc_t *d, int column) {
  return d->x_first16 + (int64_t)column * d->pitch16 / d->q;
}

int64_t pwb_aperture16(const pwb_desc_t *d, int row) {
  int64_t slope = 65536 / d->fnum16;
  return max64((int64_t)d->amin * d->pitch16, floor_div((int64_t)row * slope, 1024));
}

static int weight_index(int64_t aperture16, int64_t d16) {
  int64_t offset = d16 < 0 ? -d16 : d16;
  if (offset >= aperture16) {
    return PWB_APOD_ENTRIES;
  }
  return (int)floor_div(32 * offset, aperture16);
}

int pwb_weight(const pwb_desc_t *d, int row, int64_t d16) {
  int index = weight_index(pwb_aperture16(d, row), d16);
  return index == PWB_APOD_ENTRIES ? 0 : d->apod[index];
}

int pwb_angle_bits(int angles) {
  int bits = 0;
  while ((1 << bits) < angles) {
    bits++;
  }
  return bits;
}

static int count_passes(const pwb_desc_t *d) {
  int passes = 0;
  for (int c = 0; c < d->columns; c++) {
    if ((c / d->q) % 2 == 0) {
      passes++;
    }
  }
  return passes;
}

/* Bounds klo and khi of the samples that one angle reads over rows n0 to n1 */
static void sample_bounds(const pwb_desc_t *d, int angle, int n0, int n1, int64_t *klo,
                          int64_t *khi) {
  int last = d->columns - 1;
  int64_t slo = min64(pwb_txr(d, angle, n0, 0), pwb_txr(d, angle, n0, last)) + 32 * (int64_t)n0 -
                d->t0;
  *klo = 16 * floor_div(slo, 1024);
  int64_t span16 = max64(pwb_x16(d, last), 127 * (int64_t)d->pitch16 - pwb_x16(d, 0));
  int64_t dmax16 = min64(pwb_aperture16(d, n1) - 1, span16);
  int64_t shi = max64(pwb_txr(d, angle, n1, 0), pwb_txr(d, angle, n1, last)) +
                pwb_rx64(n1, dmax16) - d->t0;
  *khi = asr(shi, 6) + 1;
}

/* First sample of a band's half */
static int64_t half_first(int64_t klo) { return max64(klo, 0); }

/* Channel buffer fit of one angle over rows n0 to n1, counting recorded samples only */
static int fits(const pwb_desc_t *d, int angle, int n0, int n1, int64_t *klo) {
  int64_t khi;
  sample_bounds(d, angle, n0, n1, klo, &khi);
  return min64(khi, d->samples - 1) - half_first(*klo) <= PWB_HALF_SAMPLES - 1;
}

static int fits_all(const pwb_desc_t *d, int n0, int n1) {
  int64_t klo;
  for (int a = 0; a < d->angles; a++) {
    if (!fits(d, a, n0, n1, &klo)) {
      return 0;
    }
  }
  return 1;
}

/* Plan every band, or return ROW_FIT */
static int plan_bands(const pwb_desc_t *d, pwb_plan_t *plan) {
  int passes = count_passes(d);
  int last_row = d->first_row + d->rows - 1;
  int accumulator_rows = PWB_ACC_ROWS * (PWB_ACC_DEPTH / passes);
  pwb_band_t *bands = NULL;
  int count = 0;
  if (plan != NULL) {
    bands = (pwb_band_t *)calloc((size_t)d->rows, sizeof(*bands));
    if (bands == NULL) {
      return -1;
    }
  }

  for (int n0 = d->first_row; n0 <= last_row;) {
    if (!fits_all(d, n0, n0)) {
      free(bands);
      return PWB_CODE_ROW_FIT;
    }

    /* Search the largest Z, the test being monotonic */
    int good = 1;
    int bad = (int)min64(last_row - n0 + 1, accumulator_rows) + 1;
    while (bad - good > 1) {
      int middle = good + (bad - good) / 2;
      if (fits_all(d, n0, n0 + middle - 1)) {
        good = middle;
      } else {
        bad = middle;
      }
    }

    if (bands != NULL) {
      pwb_band_t *band = &bands[count];
      band->row0 = n0;
      band->rows = good;
      for (int a = 0; a < d->angles; a++) {
        fits(d, a, n0, n0 + good - 1, &band->klo[a]);
        band->klo_c[a] = half_first(band->klo[a]);
        band->k_start[a] = band->klo_c[a];
        band->k_end[a] = min64(band->klo_c[a] + PWB_HALF_SAMPLES - 1, d->samples - 1);
      }
    }
    count++;
    n0 += good;
  }

  if (plan != NULL) {
    plan->passes = passes;
    plan->count = count;
    plan->band = bands;
  }
  return PWB_CODE_DONE;
}

int pwb_entry_check(const pwb_desc_t *d, pwb_plan_t *plan) {
  if (plan != NULL) {
    memset(plan, 0, sizeof(*plan));
  }
  if (d->angles == 0 || d->angles > PWB_ANGLES_MAX) {
    return PWB_CODE_ANGLES;
  }
  if (d->samples < 64 || d->samples > 8192) {
    return PWB_CODE_SAMPLES;
  }
  if ((d->ch_base | d->ch_line_stride | d->ch_angle_stride | d->out_base | d->out_stride) & 1u) {
    return PWB_CODE_ALIGN;
  }
  if (d->pitch16 < 16 || d->pitch16 > 64 || (d->q == 2 && d->pitch16 % 2 != 0)) {
    return PWB_CODE_PITCH;
  }
  if (d->columns == 0 || d->columns > 256 ||
      pwb_x16(d, d->columns - 1) > 127 * (int64_t)d->pitch16) {
    return PWB_CODE_COLUMNS;
  }
  if (d->rows == 0 || d->rows > 4096 || d->first_row + d->rows - 1 > 8191) {
    return PWB_CODE_ROWS;
  }
  if (d->fnum16 < 8 || d->fnum16 > 64 || d->amin == 0 || d->amin > 64) {
    return PWB_CODE_APERTURE;
  }
  if (d->columns > 1 && d->out_stride < 2u * (uint32_t)d->rows) {
    return PWB_CODE_OUT_STRIDE;
  }

  uint64_t last_channel = d->ch_base + (uint64_t)(d->angles - 1) * d->ch_angle_stride +
                          127u * (uint64_t)d->ch_line_stride + 2u * (uint64_t)d->samples - 1;
  uint64_t last_output = d->out_base + (uint64_t)(d->columns - 1) * d->out_stride +
                         2u * (uint64_t)d->rows - 1;
  if (last_channel > ADDRESS_LIMIT || last_output > ADDRESS_LIMIT) {
    return PWB_CODE_ADDRESS;
  }

  for (int a = 0; a < d->angles; a++) {
    if (d->row_a[a] < 0 || d->row_a[a] > ROW_A_MAX) {
      return PWB_CODE_ROW_A;
    }
  }
  int64_t col_limit = ((int64_t)d->pitch16 << 18) / d->q;
  for (int a = 0; a < d->angles; a++) {
    int64_t slope = d->col_a[a];
    if ((slope < 0 ? -slope : slope) > col_limit) {
      return PWB_CODE_COL_A;
    }
  }

  return plan_bands(d, plan);
}

void pwb_plan_free(pwb_plan_t *plan) {
  free(plan->band);
  plan->band = NULL;
  plan->count = 0;
}

void pwb_result_free(pwb_result_t *result) {
  pwb_plan_free(&result->plan);
  free(result->out);
  free(result->acc);
  free(result->exact);
  result->out = NULL;
  result->acc = NULL;
  result->exact = NULL;
}

/* Read one angle's channels, little-endian */
static void load_angle(const pwb_desc_t *d, const pwb_memory_t *memory, int angle,
                       uint8_t *bytes, int16_t *data) {
  size_t line_bytes = 2u * (size_t)d->samples;
  for (int i = 0; i < PWB_CHANNELS; i++) {
    uint64_t addr = d->ch_base + (uint64_t)angle * d->ch_angle_stride +
                    (uint64_t)i * d->ch_line_stride;
    memory->read(memory->context, addr, bytes, line_bytes);
    int16_t *line = data + (size_t)i * (size_t)d->samples;
    for (int k = 0; k < d->samples; k++) {
      line[k] = (int16_t)(uint16_t)(bytes[2 * k] | bytes[2 * k + 1] << 8);
    }
  }
}

static int sample(const int16_t *line, int samples, int64_t k) {
  return k >= 0 && k < samples ? line[k] : 0;
}

/* The word of sample k holds a recorded sample and lies outside the half from klo_c */
static int word_outside_half(int64_t klo_c, int samples, int64_t k) {
  int64_t first = 16 * asr(k, 4);
  int recorded = first <= samples - 1 && first + 15 >= 0;
  return recorded && (first < klo_c || first > klo_c + PWB_HALF_SAMPLES - 1);
}

typedef struct {
  int64_t rx64;
  double rx_exact;
  int weight;
  int inside;
} generator_t;

int pwb_model_run(const uint8_t image[PWB_DESC_BYTES], const pwb_memory_t *memory, int exact,
                  pwb_result_t *result) {
  memset(result, 0, sizeof(*result));
  pwb_desc_t *d = &result->desc;
  pwb_desc_decode(image, d);
  result->tag = d->tag;
  int code = pwb_entry_check(d, &result->plan);
  if (code < 0) {
    return -1;
  }
  result->code = code;
  if (code != PWB_CODE_DONE) {
    return code;
  }

  size_t pixels = (size_t)d->columns * (size_t)d->rows;
  int offsets = d->columns + 127 * d->q;
  result->out = (int16_t *)calloc(pixels, sizeof(int16_t));
  result->acc = (int32_t *)calloc(pixels, sizeof(int32_t));
  result->exact = exact ? (double *)calloc(pixels, sizeof(double)) : NULL;
  int *band_of_row = (int *)malloc((size_t)d->rows * sizeof(int));
  uint8_t *bytes = (uint8_t *)malloc(2u * (size_t)d->samples);
  int16_t *data = (int16_t *)malloc((size_t)PWB_CHANNELS * (size_t)d->samples * sizeof(int16_t));
  generator_t *generators = (generator_t *)malloc((size_t)offsets * sizeof(generator_t));
  if (result->out == NULL || result->acc == NULL || (exact && result->exact == NULL) ||
      band_of_row == NULL || bytes == NULL || data == NULL || generators == NULL) {
    free(band_of_row);
    free(bytes);
    free(data);
    free(generators);
    pwb_result_free(result);
    return -1;
  }
  for (int b = 0; b < result->plan.count; b++) {
    const pwb_band_t *band = &result->plan.band[b];
    for (int r = 0; r < band->rows; r++) {
      band_of_row[band->row0 - d->first_row + r] = b;
    }
  }

  int bits = pwb_angle_bits(d->angles);
  double angle_scale = ldexp(1.0, -(7 + bits));
  for (int a = 0; a < d->angles; a++) {
    load_angle(d, memory, a, bytes, data);
    for (int r = 0; r < d->rows; r++) {
      int n = d->first_row + r;
      int64_t klo_c = result->plan.band[band_of_row[r]].klo_c[a];
      int64_t aperture16 = pwb_aperture16(d, n);

      /* Receive terms of every offset x16(c) - i p16 */
      for (int m = 0; m < offsets; m++) {
        int64_t d16 = d->x_first16 + (int64_t)(m - 127 * d->q) * d->pitch16 / d->q;
        int index = weight_index(aperture16, d16);
        generator_t *g = &generators[m];
        g->rx64 = pwb_rx64(n, d16);
        g->rx_exact = sqrt(64.0 * n * n + (double)(d16 * d16)) / 16.0;
        g->inside = index < PWB_APOD_ENTRIES;
        g->weight = g->inside ? d->apod[index] : 0;
      }

      for (int c = 0; c < d->columns; c++) {
        int64_t tx = pwb_tx(d, a, n, c);
        int64_t txr = asr(tx + (1 << 15), 16);
        double tx_exact = ldexp((double)tx, -22);
        int64_t sum = 0;
        double sum_exact = 0.0;
        for (int i = 0; i < PWB_CHANNELS; i++) {
          const generator_t *g = &generators[c - d->q * i + 127 * d->q];
          if (!g->inside) {
            continue;
          }

          /* Fixed path */
          int64_t s = txr + g->rx64 - d->t0;
          int64_t k = asr(s, 6);
          int64_t f = s - 64 * k;
          if (word_outside_half(klo_c, d->samples, k) ||
              word_outside_half(klo_c, d->samples, k + 1)) {
            result->outside_half++;
          }
          if (g->weight == 0) {
            continue;
          }
          const int16_t *line = data + (size_t)i * (size_t)d->samples;
          int64_t v0 = sample(line, d->samples, k);
          int64_t v1 = sample(line, d->samples, k + 1);
          int64_t u = v0 + asr((v1 - v0) * f + 32, 6);
          sum += g->weight * u;

          /* Double path */
          if (exact) {
            double position = tx_exact + g->rx_exact - d->t0 / 64.0;
            double whole = floor(position);
            int64_t kd = (int64_t)whole;
            double w0 = sample(line, d->samples, kd);
            double w1 = sample(line, d->samples, kd + 1);
            sum_exact += g->weight * (w0 + (w1 - w0) * (position - whole));
          }
        }

        size_t pixel = (size_t)c * (size_t)d->rows + (size_t)r;
        result->acc[pixel] += (int32_t)asr(sum + ((int64_t)1 << (6 + bits)), 7 + bits);
        if (exact) {
          result->exact[pixel] += sum_exact * angle_scale;
        }
      }
    }
  }

  /* Output shift and saturation */
  for (size_t p = 0; p < pixels; p++) {
    int64_t value = result->acc[p];
    if (d->shift > 0) {
      value = asr(value + ((int64_t)1 << (d->shift - 1)), d->shift);
    }
    if (value > OUT_MAX || value < OUT_MIN) {
      result->saturated++;
      value = value > OUT_MAX ? OUT_MAX : OUT_MIN;
    }
    result->out[p] = (int16_t)value;
  }

  free(band_of_row);
  free(bytes);
  free(data);
  free(generators);
  return PWB_CODE_DONE;
}

int pwb_result_byte(const pwb_result_t *result, uint64_t addr) {
  const pwb_desc_t *d = &result->desc;
  if (result->code != PWB_CODE_DONE || result->out == NULL || addr < d->out_base) {
    return -1;
  }
  uint64_t offset = addr - d->out_base;
  uint64_t column = 0;
  if (d->columns > 1) {
    column = offset / d->out_stride;
    offset %= d->out_stride;
  }
  if (column >= (uint64_t)d->columns || offset >= 2u * (uint64_t)d->rows) {
    return -1;
  }
  uint16_t pixel = (uint16_t)result->out[column * (uint64_t)d->rows + offset / 2];
  return (offset & 1u) ? pixel >> 8 : pixel & 0xFFu;
}
