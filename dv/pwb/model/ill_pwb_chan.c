/* Plane-wave channel data */
#include "ill_pwb_chan.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define PI 3.14159265358979323846
#define PULSE_SPAN 4.0
#define NO_NOISE_DB 100.0
#define NOISE_STREAM 0x5851f42d4c957f2dull

void pwb_rng_seed(pwb_rng_t *rng, uint64_t seed) { rng->state = seed ^ 0x243f6a8885a308d3ull; }

uint64_t pwb_rng_next(pwb_rng_t *rng) {
  uint64_t z = (rng->state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double pwb_rng_uniform(pwb_rng_t *rng) { return (double)(pwb_rng_next(rng) >> 11) * 0x1.0p-53; }

double pwb_rng_gauss(pwb_rng_t *rng) {
  double u1 = 1.0 - pwb_rng_uniform(rng);
  double u2 = pwb_rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

void pwb_chan_defaults(pwb_chan_t *params) {
  memset(params, 0, sizeof(*params));
  params->seed = 1;
  params->pitch16 = 32;
  params->angles = 1;
  params->samples = 2048;
  params->period = 4.0;
  params->snr_db = NO_NOISE_DB;
  params->peak_fraction = 0.5;
}

static double radians(double degrees) { return degrees * (PI / 180.0); }

double pwb_chan_xmin(double theta, int pitch16) {
  double far = (PWB_ELEMENTS - 1) * (pitch16 / 16.0) * sin(radians(theta));
  return far < 0.0 ? far : 0.0;
}

double pwb_chan_tx_path(double theta, int pitch16, double x, double z) {
  double angle = radians(theta);
  return z * cos(angle) + x * sin(angle) - pwb_chan_xmin(theta, pitch16);
}

double pwb_chan_rx_path(int pitch16, int element, double x, double z) {
  double dx = x - element * (pitch16 / 16.0);
  return sqrt(z * z + dx * dx);
}

double pwb_chan_arrival(double theta, int pitch16, int element, double x, double z) {
  return pwb_chan_tx_path(theta, pitch16, x, z) + pwb_chan_rx_path(pitch16, element, x, z);
}

void pwb_chan_tx_terms(double theta, int pitch16, int columns_per_pitch, double x_first,
                       pwb_tx_terms_t *terms) {
  double angle = radians(theta);
  double pitch = pitch16 / 16.0;
  terms->row = 32.0 * cos(angle);
  terms->column = 64.0 * (pitch / columns_per_pitch) * sin(angle);
  terms->origin = 64.0 * (x_first * sin(angle) - pwb_chan_xmin(theta, pitch16));
}

static int32_t round_field(double value) {
  return (int32_t)(value < 0.0 ? -floor(-value + 0.5) : floor(value + 0.5));
}

void pwb_chan_tx_fields(double theta, int pitch16, int columns_per_pitch, int x_first16,
                        pwb_tx_fields_t *fields) {
  pwb_tx_terms_t terms;
  pwb_chan_tx_terms(theta, pitch16, columns_per_pitch, x_first16 / 16.0, &terms);
  fields->origin = round_field(terms.origin * 256.0);
  fields->row = round_field(terms.row * 65536.0);
  fields->column = round_field(terms.column * 65536.0);
}

typedef struct {
  double sigma;
  double decay;  /* envelope ratio change per sample */
  double turn_cos;
  double turn_sin;
  double omega;
  double offset; /* t0 in T */
  int samples;
} pulse_t;

/*
 * Add one echo to a channel. The envelope and carrier advance by
 * recurrences, so each echo costs two exponentials and one sine.
 */
static void add_echo(const pulse_t *pulse, double *line, double tau, double amplitude) {
  double centre = tau - pulse->offset;
  double reach = PULSE_SPAN * pulse->sigma;
  double first = ceil(centre - reach);
  double last = floor(centre + reach);
  if (first < 0.0) first = 0.0;
  if (last > pulse->samples - 1) last = pulse->samples - 1;
  if (first > last) {
    return;
  }

  double t = first - centre;
  double two_var = 2.0 * pulse->sigma * pulse->sigma;
  double envelope = amplitude * exp(-t * t / two_var);
  double ratio = exp(-(2.0 * t + 1.0) / two_var);
  double carrier_cos = cos(pulse->omega * t);
  double carrier_sin = sin(pulse->omega * t);
  for (int k = (int)first; k <= (int)last; k++) {
    line[k] += envelope * carrier_cos;
    envelope *= ratio;
    ratio *= pulse->decay;
    double next_cos = carrier_cos * pulse->turn_cos - carrier_sin * pulse->turn_sin;
    carrier_sin = carrier_sin * pulse->turn_cos + carrier_cos * pulse->turn_sin;
    carrier_cos = next_cos;
  }
}

/* Round half away from zero and saturate */
static int16_t to_int16(double value, long *saturated) {
  double rounded = value < 0.0 ? -floor(-value + 0.5) : floor(value + 0.5);
  if (rounded > 32767.0) {
    (*saturated)++;
    return 32767;
  }
  if (rounded < -32768.0) {
    (*saturated)++;
    return -32768;
  }
  return (int16_t)rounded;
}

static void store_le(int16_t *slot, int16_t value) {
  uint16_t bits = (uint16_t)value;
  uint8_t bytes[2] = {(uint8_t)(bits & 0xffu), (uint8_t)(bits >> 8)};
  memcpy(slot, bytes, 2);
}

int pwb_chan_generate(const pwb_chan_t *p, int16_t *buffer, size_t line_stride,
                      size_t angle_stride, pwb_chan_stats_t *stats) {
  if (p->angles < 1 || p->angles > PWB_MAX_ANGLES || p->samples < PWB_MIN_SAMPLES ||
      p->samples > PWB_MAX_SAMPLES || p->pitch16 < 1 || p->t0 < 0 || p->period < 2.0 ||
      p->sigma < 0.0 || p->peak_fraction <= 0.0 || p->target_count < 0 ||
      p->speckle_count < 0 || (p->target_count > 0 && p->targets == NULL) ||
      line_stride < (size_t)p->samples) {
    return -1;
  }
  if (p->angles > 1 && angle_stride < line_stride * PWB_ELEMENTS) {
    return -1;
  }

  size_t line_size = (size_t)p->samples;
  size_t angle_size = line_size * PWB_ELEMENTS;
  size_t set_size = angle_size * (size_t)p->angles;
  double *field = (double *)calloc(set_size, sizeof(double));
  if (field == NULL) {
    return -1;
  }

  /* Set up the pulse */
  pulse_t pulse;
  pulse.sigma = p->sigma > 0.0 ? p->sigma : 0.6 * p->period;
  pulse.decay = exp(-1.0 / (pulse.sigma * pulse.sigma));
  pulse.omega = 2.0 * PI / p->period;
  pulse.turn_cos = cos(pulse.omega);
  pulse.turn_sin = sin(pulse.omega);
  pulse.offset = p->t0 / 64.0;
  pulse.samples = p->samples;

  /* Draw the speckle */
  int total = p->target_count + p->speckle_count;
  pwb_target_t *scatterers = (pwb_target_t *)malloc(((size_t)total + 1) * sizeof(*scatterers));
  if (scatterers == NULL) {
    free(field);
    return -1;
  }
  if (p->target_count > 0) {
    memcpy(scatterers, p->targets, (size_t)p->target_count * sizeof(*scatterers));
  }
  pwb_rng_t rng;
  pwb_rng_seed(&rng, p->seed);
  for (int s = 0; s < p->speckle_count; s++) {
    pwb_target_t *t = &scatterers[p->target_count + s];
    t->x = p->speckle_x[0] + (p->speckle_x[1] - p->speckle_x[0]) * pwb_rng_uniform(&rng);
    t->z = p->speckle_z[0] + (p->speckle_z[1] - p->speckle_z[0]) * pwb_rng_uniform(&rng);
    t->amplitude = pwb_rng_gauss(&rng);
  }

  /* Sum the echoes */
  double pitch = p->pitch16 / 16.0;
  for (int a = 0; a < p->angles; a++) {
    double angle = radians(p->theta[a]);
    double tx_cos = cos(angle);
    double tx_sin = sin(angle);
    double xmin = pwb_chan_xmin(p->theta[a], p->pitch16);
    double *angle_field = field + (size_t)a * angle_size;
    for (int s = 0; s < total; s++) {
      const pwb_target_t *t = &scatterers[s];
      double tx = t->z * tx_cos + t->x * tx_sin - xmin;
      for (int i = 0; i < PWB_ELEMENTS; i++) {
        double dx = t->x - i * pitch;
        double tau = tx + sqrt(t->z * t->z + dx * dx);
        add_echo(&pulse, angle_field + (size_t)i * line_size, tau, t->amplitude);
      }
    }
  }
  free(scatterers);

  /* Add noise at the requested SNR */
  double power = 0.0;
  for (size_t i = 0; i < set_size; i++) {
    power += field[i] * field[i];
  }
  double clean_rms = sqrt(power / (double)set_size);
  double noise_sigma = 0.0;
  if (p->snr_db < NO_NOISE_DB) {
    pwb_rng_t noise;
    pwb_rng_seed(&noise, p->seed ^ NOISE_STREAM);
    noise_sigma = clean_rms * pow(10.0, -p->snr_db / 20.0);
    for (size_t i = 0; i < set_size; i++) {
      field[i] += noise_sigma * pwb_rng_gauss(&noise);
    }
  }

  /* Scale the whole set to one peak */
  double largest = 0.0;
  for (size_t i = 0; i < set_size; i++) {
    largest = fmax(largest, fabs(field[i]));
  }
  double scale = largest > 0.0 ? p->peak_fraction * PWB_FULL_SCALE / largest : 1.0;

  /* Quantize and write */
  long saturated = 0;
  double out_power = 0.0;
  int peak = 0;
  for (int a = 0; a < p->angles; a++) {
    for (int i = 0; i < PWB_ELEMENTS; i++) {
      const double *line = field + (size_t)a * angle_size + (size_t)i * line_size;
      int16_t *target = buffer + (size_t)a * angle_stride + (size_t)i * line_stride;
      for (int k = 0; k < p->samples; k++) {
        int16_t value = to_int16(line[k] * scale, &saturated);
        store_le(target + k, value);
        out_power += (double)value * value;
        int magnitude = value < 0 ? -value : value;
        if (magnitude > peak) peak = magnitude;
      }
    }
  }
  free(field);

  if (stats != NULL) {
    stats->clean_rms = clean_rms;
    stats->noise_sigma = noise_sigma;
    stats->scale = scale;
    stats->rms = sqrt(out_power / (double)set_size);
    stats->peak = peak;
    stats->saturated = saturated;
  }
  return 0;
}
