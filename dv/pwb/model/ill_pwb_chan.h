/* Plane-wave channel data */
#ifndef ILL_PWB_CHAN_H
#define ILL_PWB_CHAN_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PWB_ELEMENTS 128
#define PWB_MAX_ANGLES 16
#define PWB_MIN_SAMPLES 64
#define PWB_MAX_SAMPLES 8192
#define PWB_FULL_SCALE 32767.0

/* Distances are in sample lengths (c T), times in sample periods */
typedef struct {
  double x;
  double z;
  double amplitude;
} pwb_target_t;

typedef struct {
  uint64_t seed;
  int pitch16; /* element pitch in 1/16 sample length, 16 to 64 */
  int angles;
  double theta[PWB_MAX_ANGLES]; /* degrees */
  int samples;                  /* per channel */
  int t0;                       /* acquisition start in T/64 */
  double period;                /* samples per pulse period, 2 or more */
  double sigma;                 /* envelope in samples, 0 for 0.6 period */
  double snr_db;                /* 100 or more adds no noise */
  double peak_fraction;         /* largest magnitude over full scale */
  const pwb_target_t *targets;
  int target_count;
  int speckle_count;
  double speckle_x[2]; /* lowest and highest */
  double speckle_z[2];
} pwb_chan_t;

typedef struct {
  double clean_rms; /* noiseless data before scaling */
  double noise_sigma;
  double scale; /* counts per unit of scatterer amplitude */
  double rms;   /* int16 samples */
  int peak;
  long saturated;
} pwb_chan_stats_t;

void pwb_chan_defaults(pwb_chan_t *params);

/*
 * Writes sample k of element i at angle a to
 * buffer[a * angle_stride + i * line_stride + k] as little-endian bytes.
 * stats may be NULL. Returns 0, or -1 on a bad parameter or no memory.
 */
int pwb_chan_generate(const pwb_chan_t *params, int16_t *buffer, size_t line_stride,
                      size_t angle_stride, pwb_chan_stats_t *stats);

/* Lowest transmit path over the array span, never positive */
double pwb_chan_xmin(double theta, int pitch16);
double pwb_chan_tx_path(double theta, int pitch16, double x, double z);
double pwb_chan_rx_path(int pitch16, int element, double x, double z);

/* Echo arrival of a point at element, in T */
double pwb_chan_arrival(double theta, int pitch16, int element, double x, double z);

/* Transmit terms of one angle in T/64, unquantized */
typedef struct {
  double row;
  double column;
  double origin;
} pwb_tx_terms_t;

void pwb_chan_tx_terms(double theta, int pitch16, int columns_per_pitch, double x_first,
                       pwb_tx_terms_t *terms);

/*
 * Descriptor fields of one angle, rounded half away from zero: origin in
 * T/64 with 8 fractional bits, row and column slopes with 16
 */
typedef struct {
  int32_t origin;
  int32_t row;
  int32_t column;
} pwb_tx_fields_t;

void pwb_chan_tx_fields(double theta, int pitch16, int columns_per_pitch, int x_first16,
                        pwb_tx_fields_t *fields);

/* Seeded generator, splitmix64 */
typedef struct {
  uint64_t state;
} pwb_rng_t;

void pwb_rng_seed(pwb_rng_t *rng, uint64_t seed);
uint64_t pwb_rng_next(pwb_rng_t *rng);
double pwb_rng_uniform(pwb_rng_t *rng);
double pwb_rng_gauss(pwb_rng_t *rng);

#ifdef __cplusplus
}
#endif

#endif
