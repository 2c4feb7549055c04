/* Speckle frame generator */
#ifndef ILL_STE_SPECKLE_H
#define ILL_STE_SPECKLE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Frame B holds the scatterers of frame A moved to
 * z' = z + tz + strain * (z - z_ref) and x' = x + tx.
 * With z_ref below zero the generator uses samples / 2.
 */
typedef struct {
  uint64_t seed;
  int bmode;
  uint64_t base_a;
  uint64_t base_b;
  int stride;
  int samples;
  int lines;
  double density;          /* scatterers per sample and line */
  double centre_frequency; /* cycles per sample */
  double axial_sigma;      /* samples */
  double beam_width;       /* Gaussian sigma in lines */
  double tz;               /* samples */
  double tx;               /* lines */
  double strain;           /* -0.02 is 2% compression */
  double z_ref;            /* samples */
  double snr_db;           /* 100 or more adds no noise */
  double dynamic_range_db; /* bmode log compression */
} ste_speckle_t;

void ste_speckle_defaults(ste_speckle_t *params);

/* Returns 0, or -1 on a bad parameter */
int ste_speckle_generate(const ste_speckle_t *params);

/* Seeded generator shared by the model's tests */
typedef struct {
  uint64_t state;
} ste_rng_t;

void ste_rng_seed(ste_rng_t *rng, uint64_t seed);
uint64_t ste_rng_next(ste_rng_t *rng);
double ste_rng_uniform(ste_rng_t *rng);
double ste_rng_gauss(ste_rng_t *rng);
int ste_rng_range(ste_rng_t *rng, int lo, int hi);

/* Directed pattern kinds for ste_mem_fill_pattern */
enum {
  STE_PATTERN_CONSTANT = 0,   /* every sample set to value */
  STE_PATTERN_RANDOM = 1,     /* uniform random samples from seed */
  STE_PATTERN_ZERO_SAMPLES = 2, /* samples first to first + count - 1 of every line set to 0 */
  STE_PATTERN_ZERO_LINES = 3  /* lines first to first + count - 1 set to 0 */
};

/*
 * Writes a pattern over a frame of lines x samples at base and stride.
 * Samples are int16 little-endian (rf) or bytes (bmode). Returns 0,
 * or -1 on an unknown kind.
 */
int ste_mem_fill_pattern(int kind, int seed, int bmode, uint64_t base, int stride,
                         int samples, int lines, int value, int first, int count);

/* Copies lines of line_bytes bytes, used to make identical frames */
void ste_mem_copy_frame(uint64_t source, uint64_t destination, int stride, int line_bytes,
                        int lines);

/*
 * Generates a frame pair with the default pulse and density. tz_q8 and
 * tx_q8 are in 1/256 sample and line, strain_ppm in parts per million
 * about z_ref = samples / 2, and snr_db of 100 or more adds no noise.
 * Returns 0, or -1 on a bad parameter.
 */
int ste_speckle_make(int seed, int bmode, uint64_t base_a, uint64_t base_b, int stride,
                     int samples, int lines, int tz_q8, int tx_q8, int strain_ppm, int snr_db);

#ifdef __cplusplus
}
#endif

#endif
