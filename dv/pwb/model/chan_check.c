/* Channel data self-check */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "ill_pwb_chan.h"

#define SPECKLE_SAMPLES 2048
#define SPECKLE_ANGLES 5
#define SPECKLE_COUNT 20000
#define SPECKLE_SECONDS_MAX 5.0

static int passed;
static int failed;

static void verdict(int pass, const char *name) {
  if (pass) {
    passed++;
  } else {
    failed++;
  }
  printf("%s %s\n", pass ? "PASS" : "FAIL", name);
}

/* Check every channel's peak against the arrival of one target */
static void point_case(const char *name, double theta, int pitch16, double period, int t0,
                       double x, double z) {
  pwb_target_t target = {x, z, 1.0};
  pwb_chan_t params;
  pwb_chan_defaults(&params);
  params.pitch16 = pitch16;
  params.theta[0] = theta;
  params.t0 = t0;
  params.period = period;
  params.targets = &target;
  params.target_count = 1;

  size_t stride = (size_t)params.samples;
  int16_t *data = (int16_t *)malloc(stride * PWB_ELEMENTS * sizeof(int16_t));
  pwb_chan_stats_t stats;
  if (data == NULL || pwb_chan_generate(&params, data, stride, 0, &stats) != 0) {
    verdict(0, name);
    free(data);
    return;
  }

  printf("point %s: theta %.1f, pitch %d/16, period %.1f, t0 %d/64, target (%.2f, %.2f)\n",
         name, theta, pitch16, period, t0, x, z);
  double worst = 0.0;
  int worst_element = 0;
  for (int i = 0; i < PWB_ELEMENTS; i++) {
    const int16_t *line = data + (size_t)i * stride;
    int best = 0;
    for (int k = 1; k < params.samples; k++) {
      if (line[k] > line[best]) best = k;
    }
    double expected = pwb_chan_arrival(theta, pitch16, i, x, z) - t0 / 64.0;
    double error = fabs(best - expected);
    if (error > worst) {
      worst = error;
      worst_element = i;
    }
  }
  printf("  peak %d, worst peak offset %.3f samples at element %d\n", stats.peak, worst,
         worst_element);
  verdict(worst <= 1.0 && stats.peak == (int)floor(0.5 * PWB_FULL_SCALE + 0.5), name);
  free(data);
}

static double seconds_now(void) {
  struct timespec now;
  timespec_get(&now, TIME_UTC);
  return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

/* Time the reference speckle set and check that the seed fixes it */
static void speckle_case(void) {
  static const double thetas[SPECKLE_ANGLES] = {-8.0, -4.0, 0.0, 4.0, 8.0};
  pwb_chan_t params;
  pwb_chan_defaults(&params);
  params.seed = 7;
  params.angles = SPECKLE_ANGLES;
  memcpy(params.theta, thetas, sizeof(thetas));
  params.samples = SPECKLE_SAMPLES;
  params.t0 = 64 * 16;
  params.snr_db = 30.0;
  params.speckle_count = SPECKLE_COUNT;
  params.speckle_x[0] = -10.0;
  params.speckle_x[1] = 264.0;
  params.speckle_z[0] = 20.0;
  params.speckle_z[1] = 880.0;

  size_t stride = (size_t)params.samples;
  size_t angle_stride = stride * PWB_ELEMENTS;
  size_t size = angle_stride * SPECKLE_ANGLES;
  int16_t *first = (int16_t *)malloc(size * sizeof(int16_t));
  int16_t *second = (int16_t *)malloc(size * sizeof(int16_t));
  if (first == NULL || second == NULL) {
    verdict(0, "speckle");
    free(first);
    free(second);
    return;
  }

  printf("speckle: %d scatterers, %d angles, %d channels x %d samples, SNR %.0f dB\n",
         SPECKLE_COUNT, SPECKLE_ANGLES, PWB_ELEMENTS, SPECKLE_SAMPLES, params.snr_db);
  pwb_chan_stats_t stats;
  double start = seconds_now();
  int status = pwb_chan_generate(&params, first, stride, angle_stride, &stats);
  double elapsed = seconds_now() - start;
  printf("  generated in %.2f s, RMS %.1f counts (%.1f dB below full scale), peak %d, "
         "saturated %ld\n",
         elapsed, stats.rms, 20.0 * log10(PWB_FULL_SCALE / stats.rms), stats.peak,
         stats.saturated);
  verdict(status == 0 && elapsed <= SPECKLE_SECONDS_MAX, "speckle time");

  printf("  regenerating with the same seed\n");
  pwb_chan_generate(&params, second, stride, angle_stride, NULL);
  verdict(memcmp(first, second, size * sizeof(int16_t)) == 0, "speckle seed repeat");

  printf("  regenerating with another seed\n");
  params.seed = 8;
  pwb_chan_generate(&params, second, stride, angle_stride, NULL);
  verdict(memcmp(first, second, size * sizeof(int16_t)) != 0, "speckle seed change");

  /* Print a fingerprint to compare machines */
  uint64_t hash = 0xcbf29ce484222325ull;
  const uint8_t *bytes = (const uint8_t *)first;
  for (size_t i = 0; i < size * sizeof(int16_t); i++) {
    hash = (hash ^ bytes[i]) * 0x100000001b3ull;
  }
  printf("  seed 7 fingerprint %016llx\n", (unsigned long long)hash);
  free(first);
  free(second);
}

int main(void) {
  point_case("unsteered", 0.0, 32, 4.0, 64 * 100, 127.0, 300.0);
  point_case("steered_minus8", -8.0, 32, 4.0, 64 * 100 + 17, 80.3, 420.6);
  point_case("steered_plus8_p8", 8.0, 48, 8.0, 64 * 50 + 40, 200.0, 250.25);
  point_case("wide_pitch_near", 4.0, 64, 8.0, 0, 10.0, 60.0);
  point_case("narrow_pitch", -16.0, 16, 4.0, 64 * 30, 32.0, 700.0);
  speckle_case();
  printf("chan_check: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
