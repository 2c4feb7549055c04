/* Speckle frame generator */
#include "ill_ste_speckle.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ill_ste_mem.h"

#define PULSE_STEPS 1024
#define AXIAL_SPAN 4.0
#define LATERAL_SPAN 3.5

void ste_rng_seed(ste_rng_t *rng, uint64_t seed) { rng->state = seed ^ 0x6a09e667f3bcc909ull; }

/* splitmix64 */
uint64_t ste_rng_next(ste_rng_t *rng) {
  uint64_t z = (rng->state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double ste_rng_uniform(ste_rng_t *rng) { return (double)(ste_rng_next(rng) >> 11) * 0x1.0p-53; }

double ste_rng_gauss(ste_rng_t *rng) {
  double u1 = 1.0 - ste_rng_uniform(rng);
  double u2 = ste_rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

int ste_rng_range(ste_rng_t *rng, int lo, int hi) {
  uint64_t span = (uint64_t)((int64_t)hi - lo + 1);
  return (int)(lo + (int64_t)(ste_rng_next(rng) % span));
}

void ste_speckle_defaults(ste_speckle_t *params) {
  memset(params, 0, sizeof(*params));
  params->seed = 1;
  params->stride = 4096;
  params->samples = 2048;
  params->lines = 128;
  params->density = 0.5;
  params->centre_frequency = 0.05;
  params->axial_sigma = 10.0;
  params->beam_width = 1.0;
  params->z_ref = -1.0;
  params->snr_db = 100.0;
  params->dynamic_range_db = 50.0;
}

/* lround without the library call, exact for |x| below 2^52 */
static long round_half_away(double x) {
  long whole = (long)x;
  double fraction = x - (double)whole;
  return whole + (fraction >= 0.5) - (fraction <= -0.5);
}

typedef struct {
  const ste_speckle_t *params;
  int table_half;
  size_t table_rows;
  double *pulse_re;
  double *pulse_im;
  double *re;
  double *im;
} field_t;

/* Add one scatterer to the field */
static void add_scatterer(field_t *f, double z, double x, double amplitude) {
  const ste_speckle_t *p = f->params;
  int x_lo = (int)ceil(x - LATERAL_SPAN * p->beam_width);
  int x_hi = (int)floor(x + LATERAL_SPAN * p->beam_width);
  int z_lo = (int)ceil(z - AXIAL_SPAN * p->axial_sigma);
  int z_hi = (int)floor(z + AXIAL_SPAN * p->axial_sigma);
  if (x_lo < 0) x_lo = 0;
  if (x_hi > p->lines - 1) x_hi = p->lines - 1;
  if (z_lo < 0) z_lo = 0;
  if (z_hi > p->samples - 1) z_hi = p->samples - 1;
  if (x_lo > x_hi || z_lo > z_hi) {
    return;
  }

  for (int line = x_lo; line <= x_hi; line++) {
    double dx = (line - x) / p->beam_width;
    double weight = amplitude * exp(-0.5 * dx * dx);
    double *re = f->re + (size_t)line * (size_t)p->samples;
    double *im = f->im ? f->im + (size_t)line * (size_t)p->samples : NULL;
    for (int s = z_lo; s <= z_hi; s++) {
      size_t index = (size_t)(round_half_away((s - z) * PULSE_STEPS) + f->table_half);
      size_t slot = (index % PULSE_STEPS) * f->table_rows + index / PULSE_STEPS;
      re[s] += weight * f->pulse_re[slot];
      if (im) {
        im[s] += weight * f->pulse_im[slot];
      }
    }
  }
}

static void write_sample(const ste_speckle_t *p, uint64_t base, int line, int s, int value) {
  uint64_t addr = base + (uint64_t)line * (uint64_t)p->stride;
  if (p->bmode) {
    ste_mem_write8(addr + (uint64_t)s, (uint8_t)value);
  } else {
    uint8_t bytes[2] = {(uint8_t)(value & 0xff), (uint8_t)((value >> 8) & 0xff)};
    ste_mem_write_bytes(addr + 2 * (uint64_t)s, bytes, 2);
  }
}

int ste_speckle_generate(const ste_speckle_t *p) {
  if (p->samples < 1 || p->lines < 1 || p->density <= 0.0 || p->axial_sigma <= 0.0 ||
      p->beam_width <= 0.0 || p->strain <= -0.5 || p->stride < p->samples * (p->bmode ? 1 : 2)) {
    return -1;
  }
  size_t frame_size = (size_t)p->samples * (size_t)p->lines;
  double z_ref = p->z_ref < 0.0 ? p->samples / 2.0 : p->z_ref;

  /*
   * Build the pulse table, ordered by fractional step and then by whole
   * sample, so one scatterer's samples read neighbouring entries
   */
  field_t field[2];
  int table_half = (int)ceil(AXIAL_SPAN * p->axial_sigma + 2.0) * PULSE_STEPS;
  size_t table_size = 2 * (size_t)table_half + 1;
  size_t table_rows = (table_size + PULSE_STEPS - 1) / PULSE_STEPS;
  double *pulse_re = (double *)calloc(table_rows * PULSE_STEPS, sizeof(double));
  double *pulse_im = (double *)calloc(table_rows * PULSE_STEPS, sizeof(double));
  for (size_t i = 0; i < table_size; i++) {
    double t = ((double)i - table_half) / PULSE_STEPS;
    double envelope = exp(-0.5 * t * t / (p->axial_sigma * p->axial_sigma));
    double phase = 6.283185307179586 * p->centre_frequency * t;
    size_t slot = (i % PULSE_STEPS) * table_rows + i / PULSE_STEPS;
    pulse_re[slot] = envelope * cos(phase);
    pulse_im[slot] = envelope * sin(phase);
  }
  for (int k = 0; k < 2; k++) {
    field[k].params = p;
    field[k].table_half = table_half;
    field[k].table_rows = table_rows;
    field[k].pulse_re = pulse_re;
    field[k].pulse_im = pulse_im;
    field[k].re = (double *)calloc(frame_size, sizeof(double));
    field[k].im = p->bmode ? (double *)calloc(frame_size, sizeof(double)) : NULL;
  }

  /* Cover both frames with scatterers */
  double z_back_lo = (0.0 - p->tz + p->strain * z_ref) / (1.0 + p->strain);
  double z_back_hi = (p->samples - p->tz + p->strain * z_ref) / (1.0 + p->strain);
  double pad_z = AXIAL_SPAN * p->axial_sigma + 1.0;
  double pad_x = LATERAL_SPAN * p->beam_width + 1.0;
  double z_lo = fmin(0.0, z_back_lo) - pad_z;
  double z_hi = fmax((double)p->samples, z_back_hi) + pad_z;
  double x_lo = fmin(0.0, -p->tx) - pad_x;
  double x_hi = fmax((double)p->lines, p->lines - p->tx) + pad_x;
  long count = lround((z_hi - z_lo) * (x_hi - x_lo) * p->density);

  /* Place scatterers and move them for frame B */
  ste_rng_t rng;
  ste_rng_seed(&rng, p->seed);
  for (long i = 0; i < count; i++) {
    double z = z_lo + (z_hi - z_lo) * ste_rng_uniform(&rng);
    double x = x_lo + (x_hi - x_lo) * ste_rng_uniform(&rng);
    double amplitude = ste_rng_gauss(&rng);
    add_scatterer(&field[0], z, x, amplitude);
    add_scatterer(&field[1], z + p->tz + p->strain * (z - z_ref), x + p->tx, amplitude);
  }

  /* Add noise at the requested SNR */
  double power = 0.0;
  for (size_t i = 0; i < frame_size; i++) {
    power += field[0].re[i] * field[0].re[i];
  }
  if (p->snr_db < 100.0) {
    double sigma = sqrt(power / (double)frame_size) * pow(10.0, -p->snr_db / 20.0);
    for (int k = 0; k < 2; k++) {
      for (size_t i = 0; i < frame_size; i++) {
        field[k].re[i] += sigma * ste_rng_gauss(&rng);
        if (field[k].im) {
          field[k].im[i] += sigma * ste_rng_gauss(&rng);
        }
      }
    }
  }

  /* Scale to the sample format and write */
  double peak = 0.0;
  for (int k = 0; k < 2; k++) {
    for (size_t i = 0; i < frame_size; i++) {
      double value = field[k].im ? hypot(field[k].re[i], field[k].im[i]) : fabs(field[k].re[i]);
      peak = fmax(peak, value);
    }
  }
  if (peak <= 0.0) {
    peak = 1.0;
  }
  for (int k = 0; k < 2; k++) {
    uint64_t base = k ? p->base_b : p->base_a;
    for (int line = 0; line < p->lines; line++) {
      for (int s = 0; s < p->samples; s++) {
        size_t i = (size_t)line * (size_t)p->samples + (size_t)s;
        int value;
        if (p->bmode) {
          double envelope = hypot(field[k].re[i], field[k].im[i]) / peak;
          double level = envelope > 0.0 ? 1.0 + 20.0 * log10(envelope) / p->dynamic_range_db : 0.0;
          value = (int)lround(255.0 * fmin(fmax(level, 0.0), 1.0));
        } else {
          value = (int)lround(field[k].re[i] * (0.9 * 32767.0 / peak));
        }
        write_sample(p, base, line, s, value);
      }
    }
    free(field[k].re);
    free(field[k].im);
  }
  free(pulse_re);
  free(pulse_im);
  return 0;
}

int ste_speckle_make(int seed, int bmode, uint64_t base_a, uint64_t base_b, int stride,
                     int samples, int lines, int tz_q8, int tx_q8, int strain_ppm, int snr_db) {
  ste_speckle_t p;
  ste_speckle_defaults(&p);
  p.seed = (uint64_t)(uint32_t)seed;
  p.bmode = bmode != 0;
  p.base_a = base_a;
  p.base_b = base_b;
  p.stride = stride;
  p.samples = samples;
  p.lines = lines;
  p.tz = tz_q8 / 256.0;
  p.tx = tx_q8 / 256.0;
  p.strain = strain_ppm * 1e-6;
  p.snr_db = snr_db;
  return ste_speckle_generate(&p);
}

int ste_mem_fill_pattern(int kind, int seed, int bmode, uint64_t base, int stride, int samples,
                         int lines, int value, int first, int count) {
  ste_rng_t rng;
  ste_rng_seed(&rng, (uint64_t)(uint32_t)seed);
  ste_speckle_t p;
  ste_speckle_defaults(&p);
  p.bmode = bmode != 0;
  p.stride = stride;
  for (int line = 0; line < lines; line++) {
    for (int s = 0; s < samples; s++) {
      int sample;
      switch (kind) {
        case STE_PATTERN_CONSTANT:
          sample = value;
          break;

        /* Value 0 asks for the full range, otherwise -value to value (rf) or 0 to value */
        case STE_PATTERN_RANDOM:
          if (bmode) {
            sample = ste_rng_range(&rng, 0, value > 0 ? value : 255);
          } else {
            sample = value > 0 ? ste_rng_range(&rng, -value, value) : ste_rng_range(&rng, -32768, 32767);
          }
          break;
        case STE_PATTERN_ZERO_SAMPLES:
          if (s < first || s >= first + count) {
            continue;
          }
          sample = 0;
          break;
        case STE_PATTERN_ZERO_LINES:
          if (line < first || line >= first + count) {
            continue;
          }
          sample = 0;
          break;
        default:
          return -1;
      }
      write_sample(&p, base, line, s, sample);
    }
  }
  return 0;
}

void ste_mem_copy_frame(uint64_t source, uint64_t destination, int stride, int line_bytes,
                        int lines) {
  uint8_t *buffer = (uint8_t *)malloc((size_t)line_bytes + 1);
  for (int line = 0; line < lines; line++) {
    uint64_t offset = (uint64_t)line * (uint64_t)stride;
    ste_mem_read_bytes(source + offset, buffer, (size_t)line_bytes);
    ste_mem_write_bytes(destination + offset, buffer, (size_t)line_bytes);
  }
  free(buffer);
}
