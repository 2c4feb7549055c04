/* Speckle-tracking reference model */
#include "ill_ste_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ill_ste_mem.h"

typedef __int128 int128_t;
typedef unsigned __int128 uint128_t;

#define MAX_LAGS ((2 * 64 + 1) * (2 * 8 + 1))
#define HALF_BAND_TAPS 11

static const int half_band[HALF_BAND_TAPS] = {3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

/* Arithmetic helpers */
static int64_t shift_right(int64_t x, int s) { return x >= 0 ? x >> s : ~((~x) >> s); }

static int128_t shift_right_wide(int128_t x, int s) { return x >= 0 ? x >> s : ~((~x) >> s); }

static int64_t saturate(int64_t x, int width) {
  int64_t hi = ((int64_t)1 << (width - 1)) - 1;
  int64_t lo = -hi - 1;
  return x > hi ? hi : (x < lo ? lo : x);
}

static int sign_of(int64_t x) { return (x > 0) - (x < 0); }

/* Job registers */
void ste_job_decode(const unsigned int *regs, ste_job_t *job) {
  memset(job, 0, sizeof(*job));
  job->frame_a = regs[STE_REG_FRAME_A_LO] | (uint64_t)(regs[STE_REG_FRAME_A_HI] & 0xff) << 32;
  job->frame_b = regs[STE_REG_FRAME_B_LO] | (uint64_t)(regs[STE_REG_FRAME_B_HI] & 0xff) << 32;
  job->result = regs[STE_REG_RESULT_LO] | (uint64_t)(regs[STE_REG_RESULT_HI] & 0xff) << 32;
  job->stride = regs[STE_REG_STRIDE] & 0xffffff;
  job->samples = (int)(regs[STE_REG_FRAME_SIZE] & 0x3fff);
  job->lines = (int)((regs[STE_REG_FRAME_SIZE] >> 16) & 0x3ff);
  job->z0 = (int)(regs[STE_REG_GRID_FIRST] & 0x3fff);
  job->x0 = (int)((regs[STE_REG_GRID_FIRST] >> 16) & 0x1ff);
  job->dz = (int)(regs[STE_REG_GRID_STEP] & 0x3fff);
  job->dx = (int)((regs[STE_REG_GRID_STEP] >> 16) & 0x1ff);
  job->nz = (int)(regs[STE_REG_GRID_COUNT] & 0x1ff);
  job->nx = (int)((regs[STE_REG_GRID_COUNT] >> 16) & 0x1ff);
  job->levels = (int)(regs[STE_REG_JOB_MODE] & 3);
  job->bmode = (int)((regs[STE_REG_JOB_MODE] >> 8) & 1);
  job->window = (int)(regs[STE_REG_STRAIN] & 0x1f);
  job->threshold = (int16_t)(regs[STE_REG_STRAIN] >> 16);
  job->mean_window = (int)(regs[STE_REG_BMODE_MEAN] & 0x1ff);
  job->tag = (int)(regs[STE_REG_TAG] & 0xffff);
  for (int n = 0; n < STE_MAX_LEVELS; n++) {
    unsigned kernel = regs[STE_REG_LEVEL_KERNEL0 + 4 * n];
    unsigned search = regs[STE_REG_LEVEL_SEARCH0 + 4 * n];
    job->level[n].ka = (int)(kernel & 0x1ff);
    job->level[n].kl = (int)((kernel >> 16) & 0xf);
    job->level[n].dlog = (int)((kernel >> 24) & 3);
    job->level[n].sa = (int)(search & 0x7f);
    job->level[n].sl = (int)((search >> 16) & 0xf);
  }
}

void ste_job_encode(const ste_job_t *job, unsigned int *regs) {
  memset(regs, 0, STE_REG_WORDS * sizeof(*regs));
  regs[STE_REG_FRAME_A_LO] = (unsigned)job->frame_a;
  regs[STE_REG_FRAME_A_HI] = (unsigned)(job->frame_a >> 32) & 0xff;
  regs[STE_REG_FRAME_B_LO] = (unsigned)job->frame_b;
  regs[STE_REG_FRAME_B_HI] = (unsigned)(job->frame_b >> 32) & 0xff;
  regs[STE_REG_RESULT_LO] = (unsigned)job->result;
  regs[STE_REG_RESULT_HI] = (unsigned)(job->result >> 32) & 0xff;
  regs[STE_REG_STRIDE] = job->stride & 0xffffff;
  regs[STE_REG_FRAME_SIZE] = ((unsigned)job->samples & 0x3fff) | ((unsigned)job->lines & 0x3ff) << 16;
  regs[STE_REG_GRID_FIRST] = ((unsigned)job->z0 & 0x3fff) | ((unsigned)job->x0 & 0x1ff) << 16;
  regs[STE_REG_GRID_STEP] = ((unsigned)job->dz & 0x3fff) | ((unsigned)job->dx & 0x1ff) << 16;
  regs[STE_REG_GRID_COUNT] = ((unsigned)job->nz & 0x1ff) | ((unsigned)job->nx & 0x1ff) << 16;
  regs[STE_REG_JOB_MODE] = ((unsigned)job->levels & 3) | ((unsigned)job->bmode & 1) << 8;
  regs[STE_REG_STRAIN] = ((unsigned)job->window & 0x1f) | ((unsigned)job->threshold & 0xffff) << 16;
  regs[STE_REG_BMODE_MEAN] = (unsigned)job->mean_window & 0x1ff;
  regs[STE_REG_TAG] = (unsigned)job->tag & 0xffff;
  for (int n = 0; n < STE_MAX_LEVELS; n++) {
    const ste_level_t *level = &job->level[n];
    regs[STE_REG_LEVEL_KERNEL0 + 4 * n] = ((unsigned)level->ka & 0x1ff) |
                                          ((unsigned)level->kl & 0xf) << 16 |
                                          ((unsigned)level->dlog & 3) << 24;
    regs[STE_REG_LEVEL_SEARCH0 + 4 * n] = ((unsigned)level->sa & 0x7f) |
                                          ((unsigned)level->sl & 0xf) << 16;
  }
}

/* log2 of a legal bmode mean window, -1 otherwise */
static int mean_window_log(int window) {
  for (int m = 4; m <= 8; m++) {
    if (window == 1 << m) {
      return m;
    }
  }
  return -1;
}

/* Entry check, first failing rule */
int ste_job_entry(const ste_job_t *job, int bmode, int queue_count) {
  uint64_t sample_bytes = bmode ? 1 : 2;
  uint64_t limit = (uint64_t)1 << 40;
  uint64_t lines = (uint64_t)job->lines;
  uint64_t row = (uint64_t)job->samples * sample_bytes;
  int max_levels = bmode ? 2 : 3;

  if (queue_count >= STE_QUEUE_DEPTH) {
    return STE_ENTRY_QUEUE_FULL;
  }
  if (job->bmode != (bmode != 0)) {
    return STE_ENTRY_FORMAT;
  }
  if (job->lines == 0 || job->lines > 512 || job->samples < 8 || job->samples > 8192) {
    return STE_ENTRY_FRAME_SIZE;
  }
  if ((!bmode && ((job->frame_a & 1) || (job->frame_b & 1) || (job->stride & 1))) ||
      (job->result & 7)) {
    return STE_ENTRY_ALIGN;
  }
  if ((uint64_t)job->stride < row) {
    return STE_ENTRY_STRIDE;
  }
  if (job->frame_a + (lines - 1) * job->stride + row > limit ||
      job->frame_b + (lines - 1) * job->stride + row > limit ||
      job->result + 8 * (uint64_t)job->nz * (uint64_t)job->nx > limit) {
    return STE_ENTRY_ADDRESS;
  }
  if (job->nz == 0 || job->nz > 256 || job->nx == 0 || job->nx > 256 || job->nz * job->nx > 8192) {
    return STE_ENTRY_GRID_COUNT;
  }
  if (job->z0 + (job->nz - 1) * job->dz > job->samples - 1 ||
      job->x0 + (job->nx - 1) * job->dx > job->lines - 1 || (job->dz == 0 && job->nz > 1) ||
      (job->dx == 0 && job->nx > 1)) {
    return STE_ENTRY_GRID_RANGE;
  }
  if (job->levels == 0 || job->levels > max_levels) {
    return STE_ENTRY_LEVEL_COUNT;
  }
  for (int n = 0; n < job->levels; n++) {
    if (job->level[n].ka < 8 || job->level[n].ka > 256 || job->level[n].kl < 1 ||
        job->level[n].kl > 15) {
      return STE_ENTRY_KERNEL;
    }
  }
  for (int n = 0; n < job->levels; n++) {
    if (job->level[n].sa > 64 || job->level[n].sl > 8) {
      return STE_ENTRY_SEARCH;
    }
  }
  if (job->window < 3 || job->window > 31) {
    return STE_ENTRY_STRAIN;
  }
  if (bmode && mean_window_log(job->mean_window) < 0) {
    return STE_ENTRY_MEAN_WINDOW;
  }
  return STE_ENTRY_OK;
}

int ste_model_entry(const unsigned int *regs, int bmode, int queue_count) {
  ste_job_t job;
  ste_job_decode(regs, &job);
  return ste_job_entry(&job, bmode, queue_count);
}

/* Reciprocal square root and NCC */
static int error_count;
static uint32_t rsqrt_table[64];
static int rsqrt_ready;

uint32_t ste_rsqrt_table(int index) {
  if (!rsqrt_ready) {
    for (int i = 16; i < 64; i++) {
      rsqrt_table[i] = (uint32_t)floor(4194304.0 / sqrt((i + 0.5) / 64.0) + 0.5);
    }
    rsqrt_ready = 1;
  }
  return index >= 16 && index < 64 ? rsqrt_table[index] : 0;
}

static int bit_length(uint128_t x) {
  int n = 0;
  while (x) {
    x >>= 1;
    n++;
  }
  return n;
}

int ste_ncc(int64_t c, int64_t ek, int64_t e) {
  uint128_t p = (uint128_t)(uint64_t)ek * (uint64_t)e;
  if (ek <= 0 || e <= 0 || p == 0) {
    return 0;
  }

  /* Normalize to M in [2^22, 2^24) */
  int q = (bit_length(p) + 1) & ~1;
  uint64_t m = q >= 24 ? (uint64_t)(p >> (q - 24)) : (uint64_t)(p << (24 - q));

  /* Seed and refine */
  uint64_t y = ste_rsqrt_table((int)(m >> 18));
  for (int step = 0; step < 2; step++) {
    uint64_t t1 = (y * y) >> 22;
    uint64_t t2 = (m * t1) >> 24;
    if (t2 > 3ull << 22 && error_count++ < 10) {
      fprintf(stderr, "ste_model: rsqrt step underflows (M %llu)\n", (unsigned long long)m);
    }
    uint64_t t3 = (3ull << 22) - t2;
    y = (y * t3) >> 23;
  }

  /* Scale and round */
  int s = q / 2 + 7;
  int128_t product = (int128_t)c * (int128_t)y + ((int128_t)1 << (s - 1));
  int128_t ncc = shift_right_wide(product, s);
  if (ncc > 32767) {
    return 32767;
  }
  return ncc < -32768 ? -32768 : (int)ncc;
}

int ste_fit_offset(int n_minus, int n0, int n_plus) {
  int den = n_minus - 2 * n0 + n_plus;
  int num = n_minus - n_plus;
  if (den >= 0) {
    return 0;
  }
  int64_t mag_num = num < 0 ? -(int64_t)num : num;
  int64_t mag_den = -(int64_t)den;
  int64_t q = (256 * mag_num + mag_den) / (2 * mag_den);
  int64_t offset = num > 0 ? -q : q;
  return offset < -127 ? -127 : (offset > 128 ? 128 : (int)offset);
}

/* Compare |cx|^2 ey with |cy|^2 ex in 192 bits */
static int compare_magnitude(uint64_t cx, uint64_t ey, uint64_t cy, uint64_t ex) {
  uint128_t square_x = (uint128_t)cx * cx;
  uint128_t square_y = (uint128_t)cy * cy;
  uint128_t low_x = (uint128_t)(uint64_t)square_x * ey;
  uint128_t low_y = (uint128_t)(uint64_t)square_y * ex;
  uint128_t high_x = (uint128_t)(uint64_t)(square_x >> 64) * ey + (low_x >> 64);
  uint128_t high_y = (uint128_t)(uint64_t)(square_y >> 64) * ex + (low_y >> 64);
  if (high_x != high_y) {
    return high_x > high_y ? 1 : -1;
  }
  uint64_t rest_x = (uint64_t)low_x;
  uint64_t rest_y = (uint64_t)low_y;
  return (rest_x > rest_y) - (rest_x < rest_y);
}

int ste_score_compare(int64_t cx, int64_t ex, int64_t cy, int64_t ey) {
  if (ex == 0 && ey == 0) {
    return 0;
  }
  if (ex == 0) {
    return -sign_of(cy);
  }
  if (ey == 0) {
    return sign_of(cx);
  }
  int sx = sign_of(cx);
  int sy = sign_of(cy);
  if (sx != sy) {
    return sx > sy ? 1 : -1;
  }
  if (sx == 0) {
    return 0;
  }
  int order = compare_magnitude((uint64_t)(cx < 0 ? -cx : cx), (uint64_t)ey,
                                (uint64_t)(cy < 0 ? -cy : cy), (uint64_t)ex);
  return sx > 0 ? order : -order;
}

/*
 * Independent score compare for the self-check, in 32-bit limbs, so a
 * fault in the 128-bit path above cannot hide itself.
 */
#define LIMBS 8

static void limbs_from(uint64_t x, uint32_t *out) {
  memset(out, 0, LIMBS * sizeof(uint32_t));
  out[0] = (uint32_t)x;
  out[1] = (uint32_t)(x >> 32);
}

static void limbs_multiply(const uint32_t *a, const uint32_t *b, uint32_t *out) {
  uint32_t result[LIMBS] = {0};
  for (int i = 0; i < LIMBS; i++) {
    if (a[i] == 0) {
      continue;
    }
    uint64_t carry = 0;
    for (int j = 0; i + j < LIMBS; j++) {
      uint64_t t = (uint64_t)a[i] * b[j] + result[i + j] + carry;
      result[i + j] = (uint32_t)t;
      carry = t >> 32;
    }
  }
  memcpy(out, result, sizeof(result));
}

static int limbs_compare(const uint32_t *a, const uint32_t *b) {
  for (int i = LIMBS - 1; i >= 0; i--) {
    if (a[i] != b[i]) {
      return a[i] > b[i] ? 1 : -1;
    }
  }
  return 0;
}

int ste_score_compare_reference(int64_t cx, int64_t ex, int64_t cy, int64_t ey) {
  int sx = ex == 0 ? 0 : sign_of(cx);
  int sy = ey == 0 ? 0 : sign_of(cy);
  if (sx != sy || sx == 0) {
    return (sx > sy) - (sx < sy);
  }
  uint32_t a[LIMBS], b[LIMBS], e[LIMBS];
  limbs_from((uint64_t)(cx < 0 ? -cx : cx), a);
  limbs_multiply(a, a, a);
  limbs_from((uint64_t)ey, e);
  limbs_multiply(a, e, a);
  limbs_from((uint64_t)(cy < 0 ? -cy : cy), b);
  limbs_multiply(b, b, b);
  limbs_from((uint64_t)ex, e);
  limbs_multiply(b, e, b);
  return sx * limbs_compare(a, b);
}

/* Level lines */
typedef struct {
  int ka;
  int kl;
  int dlog;
  int sa;
  int sl;
  int length;
  const int16_t *a;
  const int16_t *b;
} level_ctx_t;

/* Envelope minus its local mean, the window held at the line's end samples past the ends */
static void remove_local_mean(const uint8_t *envelope, int samples, int window, int32_t *out) {
  int m = mean_window_log(window);
  int half = window / 2;
  int64_t sum = 0;
  for (int j = -half; j < half; j++) {
    sum += envelope[j < 0 ? 0 : (j > samples - 1 ? samples - 1 : j)];
  }
  for (int z = 0; z < samples; z++) {
    out[z] = (int32_t)shift_right(128 * ((int64_t)window * envelope[z] - sum) + half, m);

    /* Slide the window by one sample */
    int enter = z + half;
    int leave = z - half;
    sum += envelope[enter > samples - 1 ? samples - 1 : enter];
    sum -= envelope[leave < 0 ? 0 : leave];
  }
}

static void read_input_line(const ste_job_t *job, uint64_t base, int line, int32_t *out) {
  int sample_bytes = job->bmode ? 1 : 2;
  size_t count = (size_t)job->samples * (size_t)sample_bytes;
  uint8_t *bytes = (uint8_t *)malloc(count);
  ste_mem_read_bytes(base + (uint64_t)line * job->stride, bytes, count);
  if (job->bmode) {
    remove_local_mean(bytes, job->samples, job->mean_window, out);
  } else {
    for (int z = 0; z < job->samples; z++) {
      out[z] = (int16_t)(bytes[2 * z] | bytes[2 * z + 1] << 8);
    }
  }
  free(bytes);
}

/* Run d half-band stages; later stages keep the previous output beyond the frame */
static void decimate_line(const int32_t *input, int samples, int dlog, int16_t *out, int length) {
  if (dlog == 0) {
    for (int z = 0; z < samples; z++) {
      out[z] = (int16_t)input[z];
    }
    return;
  }
  int lo[4], hi[4];
  lo[dlog] = 0;
  hi[dlog] = length - 1;
  for (int j = dlog - 1; j >= 0; j--) {
    lo[j] = 2 * lo[j + 1] - 5;
    hi[j] = 2 * hi[j + 1] + 5;
  }

  int32_t *previous = NULL;
  for (int j = 1; j <= dlog; j++) {
    int count = hi[j] - lo[j] + 1;
    int32_t *stage = (int32_t *)malloc((size_t)count * sizeof(int32_t));
    for (int m = lo[j]; m <= hi[j]; m++) {
      int64_t sum = 0;
      for (int k = 0; k < HALF_BAND_TAPS; k++) {
        int index = 2 * m + k - 5;
        int32_t x;
        if (j == 1) {
          x = index >= 0 && index < samples ? input[index] : 0;
        } else {
          x = previous[index - lo[j - 1]];
        }
        sum += (int64_t)half_band[k] * x;
      }
      stage[m - lo[j]] = (int32_t)saturate(shift_right(sum + 256, 9), 16);
    }
    free(previous);
    previous = stage;
  }
  for (int n = 0; n < length; n++) {
    out[n] = (int16_t)previous[n];
  }
  free(previous);
}

static int16_t *build_level(const ste_job_t *job, uint64_t base, int dlog, int length) {
  int16_t *lines = (int16_t *)malloc((size_t)length * (size_t)job->lines * sizeof(int16_t));
  int32_t *input = (int32_t *)malloc((size_t)job->samples * sizeof(int32_t));
  for (int x = 0; x < job->lines; x++) {
    read_input_line(job, base, x, input);
    decimate_line(input, job->samples, dlog, lines + (size_t)x * (size_t)length, length);
  }
  free(input);
  return lines;
}

/* Legal window of one kernel at one centre */
typedef struct {
  int a_lo;
  int a_hi;
  int l_lo;
  int l_hi;
  int empty;
  int64_t ek;
  int64_t c[MAX_LAGS];
  int64_t e[MAX_LAGS];
} window_t;

static int lag_index(const window_t *w, int a, int l) {
  return (l - w->l_lo) * (w->a_hi - w->a_lo + 1) + (a - w->a_lo);
}

static void evaluate_window(const level_ctx_t *ctx, int lines, const ste_kernel_t *k, int ca,
                            int cl, int correlate, window_t *w) {
  int ka = k->za1c - k->za0c + 1;
  int kl = k->xl1c - k->xl0c + 1;
  int length = ctx->length;

  w->a_lo = -ctx->sa > -(ca + k->za0c) ? -ctx->sa : -(ca + k->za0c);
  w->a_hi = ctx->sa < length - 1 - k->za1c - ca ? ctx->sa : length - 1 - k->za1c - ca;
  w->l_lo = -ctx->sl > -(cl + k->xl0c) ? -ctx->sl : -(cl + k->xl0c);
  w->l_hi = ctx->sl < lines - 1 - k->xl1c - cl ? ctx->sl : lines - 1 - k->xl1c - cl;
  w->empty = w->a_lo > w->a_hi || w->l_lo > w->l_hi;

  /* Kernel energy over the clipped footprint */
  w->ek = 0;
  for (int j = 0; j < kl; j++) {
    const int16_t *ref = ctx->a + (size_t)(k->xl0c + j) * length + k->za0c;
    for (int i = 0; i < ka; i++) {
      w->ek += (int32_t)ref[i] * ref[i];
    }
  }
  if (w->empty || w->ek == 0 || !correlate) {
    return;
  }

  /* C and E for every legal lag */
  int lags_a = w->a_hi - w->a_lo + 1;
  for (int l = w->l_lo; l <= w->l_hi; l++) {
    int64_t *c = w->c + (size_t)(l - w->l_lo) * lags_a;
    int64_t *e = w->e + (size_t)(l - w->l_lo) * lags_a;
    memset(c, 0, (size_t)lags_a * sizeof(int64_t));
    memset(e, 0, (size_t)lags_a * sizeof(int64_t));
    for (int j = 0; j < kl; j++) {
      const int16_t *ref = ctx->a + (size_t)(k->xl0c + j) * length + k->za0c;
      const int16_t *search =
          ctx->b + (size_t)(k->xl0c + cl + l + j) * length + (k->za0c + ca + w->a_lo);
      int64_t energy = 0;
      for (int i = 0; i < ka; i++) {
        energy += (int32_t)search[i] * search[i];
      }
      for (int a = 0; a < lags_a; a++) {
        const int16_t *s = search + a;
        int64_t sum = 0;
        for (int i = 0; i < ka; i++) {
          sum += (int32_t)ref[i] * s[i];
        }
        c[a] += sum;
        if (a > 0) {
          energy += (int32_t)s[ka - 1] * s[ka - 1] - (int32_t)s[-1] * s[-1];
        }
        e[a] += energy;
      }
    }
  }
}

/* Exact argmax, smaller a then smaller l on ties */
static void find_peak(const window_t *w, int *peak_a, int *peak_l) {
  int best_a = w->a_lo;
  int best_l = w->l_lo;
  int best = lag_index(w, best_a, best_l);
  for (int a = w->a_lo; a <= w->a_hi; a++) {
    for (int l = w->l_lo; l <= w->l_hi; l++) {
      int i = lag_index(w, a, l);
      if (ste_score_compare(w->c[i], w->e[i], w->c[best], w->e[best]) > 0) {
        best = i;
        best_a = a;
        best_l = l;
      }
    }
  }
  *peak_a = best_a;
  *peak_l = best_l;
}

static int check_peak(const window_t *w, int peak_a, int peak_l) {
  int best = lag_index(w, peak_a, peak_l);
  for (int l = w->l_lo; l <= w->l_hi; l++) {
    for (int a = w->a_lo; a <= w->a_hi; a++) {
      int i = lag_index(w, a, l);
      int order = ste_score_compare_reference(w->c[i], w->e[i], w->c[best], w->e[best]);
      if (order > 0 || (order == 0 && (a < peak_a || (a == peak_a && l < peak_l)))) {
        return 0;
      }
    }
  }
  return 1;
}

static double double_ncc(int64_t c, int64_t ek, int64_t e) {
  if (ek == 0 || e == 0) {
    return 0.0;
  }
  return (double)c / sqrt((double)ek * (double)e);
}

static double double_fit(double n_minus, double n0, double n_plus) {
  double den = n_minus - 2.0 * n0 + n_plus;
  if (den >= 0.0) {
    return 0.0;
  }
  double offset = (n_minus - n_plus) / (2.0 * den);
  return offset < -0.5 ? -0.5 : (offset > 0.5 ? 0.5 : offset);
}

/* Fixed-point kernel result */
static void kernel_fixed(const window_t *w, ste_kernel_t *k) {
  k->a_lo = w->a_lo;
  k->a_hi = w->a_hi;
  k->l_lo = w->l_lo;
  k->l_hi = w->l_hi;
  k->empty = w->empty;
  k->ek = w->ek;
  k->zero = w->ek == 0;
  k->exact = 1;
  k->u = 256 * k->ca;
  k->v = 256 * k->cl;
  if (w->empty || w->ek == 0) {
    k->edge = w->empty;
    return;
  }

  k->searched = 1;
  find_peak(w, &k->peak_a, &k->peak_l);
  k->exact = check_peak(w, k->peak_a, k->peak_l);
  if (!k->exact && error_count++ < 10) {
    fprintf(stderr, "ste_model: peak (%d, %d) is not the exact maximum\n", k->peak_a, k->peak_l);
  }
  int best = lag_index(w, k->peak_a, k->peak_l);
  k->c_peak = w->c[best];
  k->e_peak = w->e[best];
  k->ncc = ste_ncc(w->c[best], w->ek, w->e[best]);

  /* Fit each axis that is not an edge */
  int edge_a = k->peak_a == w->a_lo || k->peak_a == w->a_hi;
  int edge_l = k->peak_l == w->l_lo || k->peak_l == w->l_hi;
  k->edge = edge_a || edge_l;
  if (!edge_a) {
    int minus = lag_index(w, k->peak_a - 1, k->peak_l);
    int plus = lag_index(w, k->peak_a + 1, k->peak_l);
    k->ncc_a_minus = ste_ncc(w->c[minus], w->ek, w->e[minus]);
    k->ncc_a_plus = ste_ncc(w->c[plus], w->ek, w->e[plus]);
    k->offset_a = ste_fit_offset(k->ncc_a_minus, k->ncc, k->ncc_a_plus);
    k->fit_a = 1;
  }
  if (!edge_l) {
    int minus = lag_index(w, k->peak_a, k->peak_l - 1);
    int plus = lag_index(w, k->peak_a, k->peak_l + 1);
    k->ncc_l_minus = ste_ncc(w->c[minus], w->ek, w->e[minus]);
    k->ncc_l_plus = ste_ncc(w->c[plus], w->ek, w->e[plus]);
    k->offset_l = ste_fit_offset(k->ncc_l_minus, k->ncc, k->ncc_l_plus);
    k->fit_l = 1;
  }
  k->u = (k->ca + k->peak_a) * 256 + k->offset_a;
  k->v = (k->cl + k->peak_l) * 256 + k->offset_l;
}

/* Double-precision kernel result */
static void kernel_double(const window_t *w, ste_kernel_double_t *d) {
  d->a_lo = w->a_lo;
  d->a_hi = w->a_hi;
  d->l_lo = w->l_lo;
  d->l_hi = w->l_hi;
  d->empty = w->empty;
  d->zero = w->ek == 0;
  d->u = d->ca;
  d->v = d->cl;
  if (w->empty || w->ek == 0) {
    d->edge = w->empty;
    return;
  }

  find_peak(w, &d->peak_a, &d->peak_l);
  int best = lag_index(w, d->peak_a, d->peak_l);
  d->ncc = double_ncc(w->c[best], w->ek, w->e[best]);
  int edge_a = d->peak_a == w->a_lo || d->peak_a == w->a_hi;
  int edge_l = d->peak_l == w->l_lo || d->peak_l == w->l_hi;
  d->edge = edge_a || edge_l;
  if (!edge_a) {
    int minus = lag_index(w, d->peak_a - 1, d->peak_l);
    int plus = lag_index(w, d->peak_a + 1, d->peak_l);
    d->offset_a = double_fit(double_ncc(w->c[minus], w->ek, w->e[minus]), d->ncc,
                             double_ncc(w->c[plus], w->ek, w->e[plus]));
  }
  if (!edge_l) {
    int minus = lag_index(w, d->peak_a, d->peak_l - 1);
    int plus = lag_index(w, d->peak_a, d->peak_l + 1);
    d->offset_l = double_fit(double_ncc(w->c[minus], w->ek, w->e[minus]), d->ncc,
                             double_ncc(w->c[plus], w->ek, w->e[plus]));
  }
  d->u = d->ca + d->peak_a + d->offset_a;
  d->v = d->cl + d->peak_l + d->offset_l;
}

/* Median of nine */
static int median_int(int *v) {
  for (int i = 1; i < 9; i++) {
    for (int j = i; j > 0 && v[j - 1] > v[j]; j--) {
      int t = v[j];
      v[j] = v[j - 1];
      v[j - 1] = t;
    }
  }
  return v[4];
}

static double median_double(double *v) {
  for (int i = 1; i < 9; i++) {
    for (int j = i; j > 0 && v[j - 1] > v[j]; j--) {
      double t = v[j];
      v[j] = v[j - 1];
      v[j - 1] = t;
    }
  }
  return v[4];
}

/* Results of the last run */
static ste_job_t last_job;
static int kernel_count;
static ste_kernel_t *results[STE_MAX_LEVELS];
static int16_t *level_lines[2][STE_MAX_LEVELS];
static int level_length[STE_MAX_LEVELS];
static uint64_t *records;
static double *double_disp_a;
static double *double_disp_l;
static double *double_ncc_peak;
static window_t scratch;

static void release(void) {
  for (int n = 0; n < STE_MAX_LEVELS; n++) {
    free(results[n]);
    free(level_lines[0][n]);
    free(level_lines[1][n]);
    results[n] = NULL;
    level_lines[0][n] = NULL;
    level_lines[1][n] = NULL;
    level_length[n] = 0;
  }
  free(records);
  free(double_disp_a);
  free(double_disp_l);
  free(double_ncc_peak);
  records = NULL;
  double_disp_a = NULL;
  double_disp_l = NULL;
  double_ncc_peak = NULL;
  kernel_count = 0;
}

static level_ctx_t level_context(int n) {
  level_ctx_t ctx;
  ctx.ka = last_job.level[n].ka;
  ctx.kl = last_job.level[n].kl;
  ctx.dlog = last_job.level[n].dlog;
  ctx.sa = last_job.level[n].sa;
  ctx.sl = last_job.level[n].sl;
  ctx.length = level_length[n];
  ctx.a = level_lines[0][n];
  ctx.b = level_lines[1][n];
  return ctx;
}

/* Kernel geometry at a level */
static void place_kernel(const ste_job_t *job, const level_ctx_t *ctx, int iz, int ix,
                         ste_kernel_t *k) {
  int z = job->z0 + iz * job->dz;
  int decimation = 1 << ctx->dlog;
  k->cz = (z + decimation / 2) >> ctx->dlog;
  if (k->cz > ctx->length - 1) {
    k->cz = ctx->length - 1;
  }
  k->cx = job->x0 + ix * job->dx;
  int za0 = k->cz - ctx->ka / 2;
  int xl0 = k->cx - ctx->kl / 2;
  k->za0c = za0 < 0 ? 0 : za0;
  k->za1c = za0 + ctx->ka - 1 > ctx->length - 1 ? ctx->length - 1 : za0 + ctx->ka - 1;
  k->xl0c = xl0 < 0 ? 0 : xl0;
  k->xl1c = xl0 + ctx->kl - 1 > job->lines - 1 ? job->lines - 1 : xl0 + ctx->kl - 1;
}

/* Centres from the previous level's field */
static void place_centres(const ste_job_t *job, int n, int iz, int ix, ste_kernel_t *k) {
  int fixed_u[9], fixed_v[9];
  double double_u[9], double_v[9];
  int count = 0;
  for (int j = -1; j <= 1; j++) {
    for (int i = -1; i <= 1; i++) {
      int z = iz + i < 0 ? 0 : (iz + i > job->nz - 1 ? job->nz - 1 : iz + i);
      int x = ix + j < 0 ? 0 : (ix + j > job->nx - 1 ? job->nx - 1 : ix + j);
      const ste_kernel_t *p = &results[n - 1][x * job->nz + z];
      fixed_u[count] = p->u;
      fixed_v[count] = p->v;
      double_u[count] = p->dbl.u;
      double_v[count] = p->dbl.v;
      count++;
    }
  }
  int s = job->level[n - 1].dlog - job->level[n].dlog;
  k->ca = (int)shift_right(median_int(fixed_u) + (1 << (7 - s)), 8 - s);
  k->cl = (int)shift_right(median_int(fixed_v) + 128, 8);
  k->dbl.ca = (int)floor(ldexp(median_double(double_u), s) + 0.5);
  k->dbl.cl = (int)floor(median_double(double_v) + 0.5);
}

static void run_level(const ste_job_t *job, int n) {
  level_ctx_t ctx = level_context(n);
  for (int ix = 0; ix < job->nx; ix++) {
    for (int iz = 0; iz < job->nz; iz++) {
      ste_kernel_t *k = &results[n][ix * job->nz + iz];
      memset(k, 0, sizeof(*k));
      place_kernel(job, &ctx, iz, ix, k);
      if (n > 0) {
        place_centres(job, n, iz, ix, k);
      }
      evaluate_window(&ctx, job->lines, k, k->ca, k->cl, 1, &scratch);
      kernel_fixed(&scratch, k);

      /* Reuse the window when both paths share a centre */
      if (k->dbl.ca != k->ca || k->dbl.cl != k->cl) {
        evaluate_window(&ctx, job->lines, k, k->dbl.ca, k->dbl.cl, 1, &scratch);
      }
      kernel_double(&scratch, &k->dbl);
    }
  }
}

/* Strain and records */
static void form_records(const ste_job_t *job) {
  int n = job->levels - 1;
  int decimation = 1 << job->level[n].dlog;
  int *disp_a = (int *)malloc((size_t)kernel_count * sizeof(int));
  for (int k = 0; k < kernel_count; k++) {
    const ste_kernel_t *r = &results[n][k];
    disp_a[k] = (int)saturate((int64_t)r->u * decimation, 20);
    double_disp_a[k] = r->dbl.u * decimation;
    double_disp_l[k] = r->dbl.v;
    double_ncc_peak[k] = r->dbl.ncc;
  }

  for (int ix = 0; ix < job->nx; ix++) {
    for (int iz = 0; iz < job->nz; iz++) {
      int k = ix * job->nz + iz;
      const ste_kernel_t *r = &results[n][k];
      int lo = iz - (job->window - 1) / 2 < 0 ? 0 : iz - (job->window - 1) / 2;
      int hi = iz + job->window / 2 > job->nz - 1 ? job->nz - 1 : iz + job->window / 2;
      int64_t count = 0, st = 0, stt = 0, su = 0, stu = 0;
      for (int j = lo; j <= hi; j++) {
        const ste_kernel_t *o = &results[n][ix * job->nz + j];
        if (o->ncc >= job->threshold) {
          int64_t t = j - lo;
          int64_t u = disp_a[ix * job->nz + j];
          count++;
          st += t;
          stt += t * t;
          su += u;
          stu += t * u;
        }
      }
      int strain = 0;
      int masked = r->ncc < job->threshold || count < 3;
      if (!masked) {
        int64_t num = 16 * (count * stu - st * su);
        int64_t den = (count * stt - st * st) * job->dz;
        int64_t mag = num < 0 ? -num : num;
        int64_t q = (2 * mag + den) / (2 * den);
        strain = (int)saturate(num >= 0 ? q : -q, 11);
      }
      int disp_l = (int)saturate(r->v, 14);
      records[k] = (uint64_t)(disp_a[k] & 0xfffff) << 44 | (uint64_t)(disp_l & 0x3fff) << 30 |
                   (uint64_t)(r->ncc & 0xffff) << 14 | (uint64_t)(strain & 0x7ff) << 3 |
                   (uint64_t)r->zero << 2 | (uint64_t)r->edge << 1 | (uint64_t)masked;
    }
  }
  free(disp_a);
}

int ste_model_run_job(const ste_job_t *job) {
  int code = ste_job_entry(job, job->bmode, 0);
  release();
  if (code != STE_ENTRY_OK) {
    return -code;
  }
  last_job = *job;
  kernel_count = job->nz * job->nx;
  records = (uint64_t *)calloc((size_t)kernel_count, sizeof(uint64_t));
  double_disp_a = (double *)calloc((size_t)kernel_count, sizeof(double));
  double_disp_l = (double *)calloc((size_t)kernel_count, sizeof(double));
  double_ncc_peak = (double *)calloc((size_t)kernel_count, sizeof(double));

  for (int n = 0; n < job->levels; n++) {
    int decimation = 1 << job->level[n].dlog;
    level_length[n] = (job->samples + decimation - 1) / decimation;
    level_lines[0][n] = build_level(job, job->frame_a, job->level[n].dlog, level_length[n]);
    level_lines[1][n] = build_level(job, job->frame_b, job->level[n].dlog, level_length[n]);
    results[n] = (ste_kernel_t *)calloc((size_t)kernel_count, sizeof(ste_kernel_t));
    run_level(job, n);
  }
  form_records(job);
  return kernel_count;
}

int ste_model_run(const unsigned int *regs, int bmode) {
  ste_job_t job;
  ste_job_decode(regs, &job);
  int code = ste_job_entry(&job, bmode, 0);
  if (code != STE_ENTRY_OK) {
    release();
    return -code;
  }
  return ste_model_run_job(&job);
}

/* Accessors */
int ste_model_kernels(void) { return kernel_count; }

int ste_model_errors(void) { return error_count; }

uint64_t ste_model_record(int k) { return k >= 0 && k < kernel_count ? records[k] : 0; }

const ste_kernel_t *ste_model_kernel(int k, int level) {
  if (k < 0 || k >= kernel_count || level < 0 || level >= last_job.levels) {
    return NULL;
  }
  return &results[level][k];
}

void ste_model_kernel_info(int k, int level, int *info) {
  memset(info, 0, STE_INFO_WORDS * sizeof(int));
  const ste_kernel_t *r = ste_model_kernel(k, level);
  if (r == NULL) {
    return;
  }
  info[STE_INFO_A_LO] = r->a_lo;
  info[STE_INFO_A_HI] = r->a_hi;
  info[STE_INFO_L_LO] = r->l_lo;
  info[STE_INFO_L_HI] = r->l_hi;
  info[STE_INFO_EMPTY] = r->empty;
  info[STE_INFO_PEAK_A] = r->peak_a;
  info[STE_INFO_PEAK_L] = r->peak_l;
  info[STE_INFO_CENTRE_A] = r->ca;
  info[STE_INFO_CENTRE_L] = r->cl;
  info[STE_INFO_ZERO] = r->zero;
  info[STE_INFO_EDGE] = r->edge;
  info[STE_INFO_NCC] = r->ncc;
  info[STE_INFO_EXACT] = r->exact;
  info[STE_INFO_U] = r->u;
  info[STE_INFO_V] = r->v;
  info[STE_INFO_SEARCHED] = r->searched;
}

int64_t ste_model_level_beats(int level) {
  if (level < 0 || level >= last_job.levels || results[level] == NULL) {
    return 0;
  }
  int64_t beats = 0;
  for (int k = 0; k < kernel_count; k++) {
    const ste_kernel_t *r = &results[level][k];
    int64_t chunks = (r->za1c - r->za0c + 1 + 15) / 16;
    int64_t lines = r->xl1c - r->xl0c + 1;
    int64_t groups = 1;
    if (!r->empty) {
      groups = (int64_t)(r->l_hi - r->l_lo + 1) * ((r->a_hi - r->a_lo + 1 + 15) / 16);
    }
    beats += groups * lines * chunks;
  }
  return beats;
}

double ste_model_double_disp_a(int k) { return k >= 0 && k < kernel_count ? double_disp_a[k] : 0.0; }

double ste_model_double_disp_l(int k) { return k >= 0 && k < kernel_count ? double_disp_l[k] : 0.0; }

double ste_model_double_ncc(int k) { return k >= 0 && k < kernel_count ? double_ncc_peak[k] : 0.0; }

int ste_model_double_ncc_map(int k, int level, double *map, int capacity) {
  const ste_kernel_t *r = ste_model_kernel(k, level);
  if (r == NULL) {
    return 0;
  }
  level_ctx_t ctx = level_context(level);
  evaluate_window(&ctx, last_job.lines, r, r->dbl.ca, r->dbl.cl, 1, &scratch);
  if (scratch.empty || scratch.ek == 0) {
    return 0;
  }
  int count = (scratch.a_hi - scratch.a_lo + 1) * (scratch.l_hi - scratch.l_lo + 1);
  if (count > capacity) {
    return -1;
  }
  for (int i = 0; i < count; i++) {
    map[i] = double_ncc(scratch.c[i], scratch.ek, scratch.e[i]);
  }
  return count;
}

const int16_t *ste_model_level_line(int frame, int level, int line, int *length) {
  if (frame < 0 || frame > 1 || level < 0 || level >= last_job.levels || line < 0 ||
      line >= last_job.lines || level_lines[frame][level] == NULL) {
    return NULL;
  }
  *length = level_length[level];
  return level_lines[frame][level] + (size_t)line * (size_t)level_length[level];
}
