/* Model accuracy and tracking check */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "ill_ste_mem.h"
#include "ill_ste_model.h"
#include "ill_ste_speckle.h"

#define BASE_A 0x0010000000ull
#define BASE_B 0x0020000000ull
#define BASE_RESULT 0x0030000000ull

#define ACCURACY_RMS_TARGET 0.02
#define ACCURACY_NCC_TARGET (1.0 / 1024.0)
#define TRACKING_HIT_TARGET 0.97
#define TRACKING_STRAIN_TARGET 0.001
#define MOTION_AXIAL_MAX 40.0
#define MOTION_LATERAL_MAX 3.0
#define TRACKING_STRAIN (-0.02)
#define TRACKING_SNR_DB 20.0
#define DEFAULT_MEAN_WINDOW 64
#define MEAN_WINDOWS 5
#define MISSES_SHOWN 5
#define SPECKLE_LAGS 32
#define SIZED_AXIAL_CELLS 8
#define SIZED_LATERAL_CELLS 4
#define SIZED_COARSE_DLOG 2

static const int mean_windows[MEAN_WINDOWS] = {16, 32, 64, 128, 256};

static int inconsistencies;

static const char *verdict(int pass) { return pass ? "PASS" : "MISS"; }

static void report_inconsistency(const char *what, int k, int level) {
  inconsistencies++;
  if (inconsistencies <= 20) {
    printf("  inconsistency: %s (kernel %d, level %d)\n", what, k, level);
  }
}

static const char *build_name(int bmode) { return bmode ? "bmode" : "rf"; }

/* Mean windows measured for a build, the rf build ignoring the field */
static int window_count(int bmode) { return bmode ? MEAN_WINDOWS : 1; }

static int window_at(int bmode, int i) { return bmode ? mean_windows[i] : DEFAULT_MEAN_WINDOW; }

static int default_window_index(int bmode) {
  for (int i = 0; i < window_count(bmode); i++) {
    if (window_at(bmode, i) == DEFAULT_MEAN_WINDOW) {
      return i;
    }
  }
  return 0;
}

/* Print one target line, with digits added until the printed value gives the same verdict */
static void target_line(const char *figure, int bmode, double value, int decimals, int at_most,
                        double limit, const char *note) {
  char text[64];
  int pass = at_most ? value <= limit : value >= limit;
  for (;; decimals++) {
    snprintf(text, sizeof(text), "%.*f", decimals, value);
    double printed = strtod(text, NULL);
    if ((at_most ? printed <= limit : printed >= limit) == pass || decimals >= 17) {
      break;
    }
  }
  printf("target: %s %s %s %s %.10g %s%s%s\n", figure, build_name(bmode), text,
         at_most ? "<=" : ">=", limit, verdict(pass), note[0] ? " " : "", note);
}

/* Reference job with its three levels, or its coarse and fine levels in the bmode build */
static void reference_job(ste_job_t *job, int bmode) {
  memset(job, 0, sizeof(*job));
  job->frame_a = BASE_A;
  job->frame_b = BASE_B;
  job->result = BASE_RESULT;
  job->bmode = bmode;
  job->stride = bmode ? 2048 : 4096;
  job->samples = 2048;
  job->lines = 128;
  job->z0 = 16;
  job->dz = 32;
  job->nz = 64;
  job->x0 = 0;
  job->dx = 2;
  job->nx = 64;
  job->window = 15;
  job->threshold = 9830;
  job->mean_window = DEFAULT_MEAN_WINDOW;
  job->level[0] = (ste_level_t){16, 5, 2, 16, 4};
  if (bmode) {
    job->levels = 2;
    job->level[1] = (ste_level_t){64, 5, 0, 4, 1};
  } else {
    job->levels = 3;
    job->level[1] = (ste_level_t){32, 5, 1, 8, 2};
    job->level[2] = (ste_level_t){64, 5, 0, 4, 1};
  }
}

/* Grid that keeps every kernel's true match inside the frame under the largest motion */
static void inset_grid(ste_job_t *job) {
  double largest_axial = MOTION_AXIAL_MAX + fabs(TRACKING_STRAIN) * job->samples / 2.0;
  int half_axial = 0, half_lateral = 0;
  for (int n = 0; n < job->levels; n++) {
    int half = (job->level[n].ka << job->level[n].dlog) / 2;
    half_axial = half > half_axial ? half : half_axial;
    half_lateral = job->level[n].kl / 2 > half_lateral ? job->level[n].kl / 2 : half_lateral;
  }
  int margin_z = (int)ceil(largest_axial) + half_axial;
  int margin_x = (int)ceil(MOTION_LATERAL_MAX) + half_lateral;
  job->z0 = margin_z;
  job->dz = (job->samples - 1 - 2 * margin_z) / (job->nz - 1);
  job->x0 = margin_x;
  job->dx = 2;
  job->nx = (job->lines - 1 - 2 * margin_x) / job->dx + 1;
}

static int make_frames(ste_job_t *job, uint64_t seed, double tz, double tx, double strain,
                       double snr_db) {
  ste_speckle_t p;
  ste_speckle_defaults(&p);
  p.seed = seed;
  p.bmode = job->bmode;
  p.base_a = job->frame_a;
  p.base_b = job->frame_b;
  p.stride = (int)job->stride;
  p.samples = job->samples;
  p.lines = job->lines;
  p.tz = tz;
  p.tx = tx;
  p.strain = strain;
  p.snr_db = snr_db;
  ste_mem_clear();
  return ste_speckle_generate(&p);
}

static int run_job(const ste_job_t *job, double *seconds) {
  clock_t start = clock();
  int count = ste_model_run_job(job);
  if (seconds) {
    *seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
  }
  if (count != job->nz * job->nx) {
    printf("  model returned %d records for %d kernels\n", count, job->nz * job->nx);
    inconsistencies++;
  }
  return count;
}

/* Sums over the kernels of one measurement */
typedef struct {
  long kernels;
  long peaks_differ;
  double sum_a;
  double sum_l;
  double worst_ncc;
  long hits;
  long strain_count;
  double strain_sum;
} tally_t;

static double rms_a(const tally_t *t) { return t->kernels ? sqrt(t->sum_a / t->kernels) : 0.0; }

static double rms_l(const tally_t *t) { return t->kernels ? sqrt(t->sum_l / t->kernels) : 0.0; }

static double hit_fraction(const tally_t *t) {
  return t->kernels ? (double)t->hits / t->kernels : 0.0;
}

static double strain_error_points(const tally_t *t) {
  double mean = t->strain_count ? t->strain_sum / t->strain_count : 0.0;
  return 100.0 * fabs(mean - TRACKING_STRAIN);
}

/* Add the last run's records against the double path */
static void add_accuracy(const ste_job_t *job, int count, tally_t *t) {
  for (int k = 0; k < count; k++) {
    uint64_t r = ste_model_record(k);
    const ste_kernel_t *fine = ste_model_kernel(k, job->levels - 1);
    double ea = ste_record_disp_a(r) / 256.0 - ste_model_double_disp_a(k);
    double el = ste_record_disp_l(r) / 256.0 - ste_model_double_disp_l(k);
    double en = fabs(ste_record_ncc(r) / 32768.0 - ste_model_double_ncc(k));
    t->sum_a += ea * ea;
    t->sum_l += el * el;
    t->worst_ncc = en > t->worst_ncc ? en : t->worst_ncc;
    t->peaks_differ += fine->ca + fine->peak_a != fine->dbl.ca + fine->dbl.peak_a ||
                       fine->cl + fine->peak_l != fine->dbl.cl + fine->dbl.peak_l;
    t->kernels++;
  }
}

/* Add the last run's records against the known motion, returns the hits */
static long add_tracking(const ste_job_t *job, int count, double tz, double tx, int show,
                         tally_t *t) {
  double z_ref = job->samples / 2.0;
  long hits = 0, misses = 0;
  for (int k = 0; k < count; k++) {
    int iz = k % job->nz;
    int ix = k / job->nz;
    int z = job->z0 + iz * job->dz;
    uint64_t r = ste_model_record(k);
    double error_a = ste_record_disp_a(r) / 256.0 - (tz + TRACKING_STRAIN * (z - z_ref));
    double error_l = ste_record_disp_l(r) / 256.0 - tx;
    if (fabs(error_a) <= 1.0 && fabs(error_l) <= 1.0) {
      hits++;
    } else if (show && misses++ < MISSES_SHOWN) {
      printf("  miss: motion (%.1f, %.1f) kernel %d (iz %d, ix %d): axial error %.2f, lateral "
             "error %.2f, NCC %.3f, flags %d%d%d\n",
             tz, tx, k, iz, ix, error_a, error_l, ste_record_ncc(r) / 32768.0, ste_record_zero(r),
             ste_record_edge(r), ste_record_masked(r));
    }
    if (!ste_record_masked(r)) {
      t->strain_sum += ste_record_strain(r) / 4096.0;
      t->strain_count++;
    }
  }
  t->hits += hits;
  t->kernels += count;
  return hits;
}

/* Fixed point against the double path, on the inset grid and the full grid */
static void accuracy(int bmode) {
  static const struct {
    uint64_t seed;
    double tz, tx, strain;
  } cases[] = {{11, 12.3, 0.6, -0.01}, {12, -7.8, -1.3, -0.02}, {13, 25.1, 2.2, 0.005}};
  tally_t inset[MEAN_WINDOWS], full;
  int chosen = default_window_index(bmode);
  memset(inset, 0, sizeof(inset));
  memset(&full, 0, sizeof(full));

  ste_job_t full_job, inset_job;
  reference_job(&full_job, bmode);
  inset_job = full_job;
  inset_grid(&inset_job);
  printf("accuracy: %s build, fixed point against the double path, reference job%s, 20 dB SNR\n",
         build_name(bmode), bmode ? " without its middle level, envelope samples" : "");
  printf("  inset grid %d x %d from (%d, %d) step (%d, %d), full grid %d x %d from (%d, %d) step "
         "(%d, %d)\n",
         inset_job.nz, inset_job.nx, inset_job.z0, inset_job.x0, inset_job.dz, inset_job.dx,
         full_job.nz, full_job.nx, full_job.z0, full_job.x0, full_job.dz, full_job.dx);
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    make_frames(&full_job, cases[c].seed, cases[c].tz, cases[c].tx, cases[c].strain, 20.0);
    for (int i = 0; i < window_count(bmode); i++) {
      inset_job.mean_window = window_at(bmode, i);
      add_accuracy(&inset_job, run_job(&inset_job, NULL), &inset[i]);
    }
    double seconds;
    int kernels = run_job(&full_job, &seconds);
    add_accuracy(&full_job, kernels, &full);
    printf("  case %zu: motion (%.2f, %.2f), strain %.3f, %d kernels, model %.2f s\n", c,
           cases[c].tz, cases[c].tx, cases[c].strain, kernels, seconds);
  }

  /* Sweep of the mean window */
  for (int i = 0; bmode && i < window_count(bmode); i++) {
    printf("  mean window %3d: inset grid axial RMS %.5f, lateral RMS %.5f, NCC error %.7f, "
           "integer peak differs in %ld\n",
           window_at(bmode, i), rms_a(&inset[i]), rms_l(&inset[i]), inset[i].worst_ncc,
           inset[i].peaks_differ);
  }

  const tally_t *in = &inset[chosen], *fu = &full;
  char note[96];
  snprintf(note, sizeof(note), "%ld kernels, integer peak differs in %ld", in->kernels,
           in->peaks_differ);
  if (bmode) {
    snprintf(note, sizeof(note), "%ld kernels, integer peak differs in %ld, mean window %d",
             in->kernels, in->peaks_differ, DEFAULT_MEAN_WINDOW);
  }
  target_line("axial_rms_inset", bmode, rms_a(in), 5, 1, ACCURACY_RMS_TARGET, note);
  target_line("lateral_rms_inset", bmode, rms_l(in), 5, 1, ACCURACY_RMS_TARGET, "");
  target_line("ncc_error_inset", bmode, in->worst_ncc, 7, 1, ACCURACY_NCC_TARGET, "");
  snprintf(note, sizeof(note), "%ld kernels, integer peak differs in %ld", fu->kernels,
           fu->peaks_differ);
  target_line("axial_rms_full", bmode, rms_a(fu), 5, 1, ACCURACY_RMS_TARGET, note);
  target_line("lateral_rms_full", bmode, rms_l(fu), 5, 1, ACCURACY_RMS_TARGET, "");
  target_line("ncc_error_full", bmode, fu->worst_ncc, 7, 1, ACCURACY_NCC_TARGET, "");
}

/* Motion cases of the tracking measurement */
static const struct {
  uint64_t seed;
  double tz, tx;
} tracking_cases[] = {{21, 40.0, 3.0}, {22, -40.0, -3.0}, {23, 40.0, -3.0}, {24, -40.0, 3.0},
                      {25, 23.7, 1.4}, {26, -11.2, -2.6}, {27, 0.0, 0.0}};
enum { TRACKING_CASES = sizeof(tracking_cases) / sizeof(tracking_cases[0]) };

/* Autocorrelation sums of the envelope, axial at 0 and lateral at 1 */
typedef struct {
  double product[2][SPECKLE_LAGS + 1];
  double count[2][SPECKLE_LAGS + 1];
} autocorrelation_t;

/* Add one frame's envelope, less its mean, to the sums */
static void add_autocorrelation(uint64_t base, int stride, int samples, int lines,
                                autocorrelation_t *sums) {
  size_t size = (size_t)samples * (size_t)lines;
  uint8_t *bytes = (uint8_t *)malloc((size_t)samples);
  double *frame = (double *)malloc(size * sizeof(double));
  double mean = 0.0;
  for (int x = 0; x < lines; x++) {
    ste_mem_read_bytes(base + (uint64_t)x * (uint64_t)stride, bytes, (size_t)samples);
    for (int z = 0; z < samples; z++) {
      frame[(size_t)x * samples + z] = bytes[z];
      mean += bytes[z];
    }
  }
  mean /= (double)size;
  for (size_t i = 0; i < size; i++) {
    frame[i] -= mean;
  }
  for (int k = 0; k <= SPECKLE_LAGS; k++) {
    for (int x = 0; x < lines; x++) {
      const double *line = frame + (size_t)x * samples;
      for (int z = 0; z + k < samples; z++) {
        sums->product[0][k] += line[z] * line[z + k];
      }
      sums->count[0][k] += samples > k ? samples - k : 0;
      if (x + k < lines) {
        const double *other = line + (size_t)k * samples;
        for (int z = 0; z < samples; z++) {
          sums->product[1][k] += line[z] * other[z];
        }
        sums->count[1][k] += samples;
      }
    }
  }
  free(frame);
  free(bytes);
}

/* Correlation coefficient at lag k */
static double coefficient(const autocorrelation_t *sums, int axis, int k) {
  return sums->product[axis][k] / sums->count[axis][k] /
         (sums->product[axis][0] / sums->count[axis][0]);
}

/* Full width at half maximum, from the first lag whose coefficient falls to one half */
static double half_maximum_width(const autocorrelation_t *sums, int axis) {
  double previous = 1.0;
  for (int k = 1; k <= SPECKLE_LAGS; k++) {
    double r = coefficient(sums, axis, k);
    if (r <= 0.5) {
      return 2.0 * (k - 1 + (previous - 0.5) / (previous - r));
    }
    previous = r;
  }
  return 2.0 * SPECKLE_LAGS;
}

/* Speckle cell of the tracking frames, in samples and lines */
static void speckle_cell(int show, double *axial, double *lateral) {
  ste_job_t job;
  autocorrelation_t sums;
  memset(&sums, 0, sizeof(sums));
  reference_job(&job, 1);
  for (int c = 0; c < TRACKING_CASES; c++) {
    make_frames(&job, tracking_cases[c].seed, tracking_cases[c].tz, tracking_cases[c].tx,
                TRACKING_STRAIN, TRACKING_SNR_DB);
    add_autocorrelation(job.frame_a, (int)job.stride, job.samples, job.lines, &sums);
    add_autocorrelation(job.frame_b, (int)job.stride, job.samples, job.lines, &sums);
  }
  *axial = half_maximum_width(&sums, 0);
  *lateral = half_maximum_width(&sums, 1);
  if (show) {
    printf("speckle: bmode envelope of the %d tracking cases, frames A and B, strain %.3f, %.0f dB "
           "SNR\n",
           TRACKING_CASES, TRACKING_STRAIN, TRACKING_SNR_DB);
    for (int axis = 0; axis < 2; axis++) {
      printf("  %s autocorrelation by lag:", axis ? "lateral" : "axial");
      for (int k = 0; k <= (axis ? 4 : 24); k += axis ? 1 : 4) {
        printf(" %d %.3f%s", k, coefficient(&sums, axis, k), k < (axis ? 4 : 24) ? "," : "");
      }
      printf("\n");
    }
    printf("  full width at half maximum: %.2f samples axially, %.2f lines laterally\n", *axial,
           *lateral);
  }
}

/* Levels of the kernels sized to the speckle cell, by the rule of the verification plan */
static void sized_levels(ste_job_t *job, double axial, double lateral) {
  int decimation = 1 << SIZED_COARSE_DLOG;
  int ka = (int)ceil(SIZED_AXIAL_CELLS * axial / decimation) * decimation;
  int kl = (int)ceil(SIZED_LATERAL_CELLS * lateral);
  kl += kl % 2 == 0;
  job->level[0] = (ste_level_t){ka / decimation, kl, SIZED_COARSE_DLOG, 16, 4};
  job->level[1] = (ste_level_t){ka, kl, 0, 4, 1};
}

/* Hit fraction and strain error of one tracking tally */
static void tracking_targets(int bmode, const char *suffix, const tally_t *t, const char *kernel) {
  char figure[64], note[128];
  snprintf(note, sizeof(note), "%ld misses of %ld", t->kernels - t->hits, t->kernels);
  if (bmode) {
    snprintf(note, sizeof(note), "%ld misses of %ld, mean window %d, %s", t->kernels - t->hits,
             t->kernels, DEFAULT_MEAN_WINDOW, kernel);
  }
  snprintf(figure, sizeof(figure), "hit_fraction%s", suffix);
  target_line(figure, bmode, hit_fraction(t), 4, 0, TRACKING_HIT_TARGET, note);
  snprintf(note, sizeof(note), "mean strain %.6f over %ld kernels, truth %.3f",
           t->strain_count ? t->strain_sum / t->strain_count : 0.0, t->strain_count,
           TRACKING_STRAIN);
  if (t->strain_count == 0) {
    printf("  no kernel passed the strain mask\n");
    inconsistencies++;
  }
  snprintf(figure, sizeof(figure), "strain_error_points%s", suffix);
  target_line(figure, bmode, strain_error_points(t), 4, 1, 100.0 * TRACKING_STRAIN_TARGET, note);
}

/* Kernels of a job as text */
static void kernel_text(const ste_job_t *job, char *text, size_t size) {
  const ste_level_t *fine = &job->level[job->levels - 1];
  const ste_level_t *coarse = &job->level[0];
  snprintf(text, size, "fine kernel %d x %d, coarse %d x %d at D %d", fine->ka, fine->kl,
           coarse->ka, coarse->kl, 1 << coarse->dlog);
}

/* Tracking against the known motion */
static void tracking(int bmode) {
  tally_t tally[MEAN_WINDOWS], sized_tally;
  long case_hits[MEAN_WINDOWS][TRACKING_CASES];
  int chosen = default_window_index(bmode);
  memset(tally, 0, sizeof(tally));
  memset(&sized_tally, 0, sizeof(sized_tally));

  ste_job_t job, sized;
  char kernel[96], sized_kernel[96];
  reference_job(&job, bmode);
  inset_grid(&job);
  kernel_text(&job, kernel, sizeof(kernel));

  /* Kernels sized to the measured speckle cell */
  if (bmode) {
    double axial, lateral;
    speckle_cell(1, &axial, &lateral);
    sized = job;
    sized_levels(&sized, axial, lateral);
    inset_grid(&sized);
    sized.mean_window = DEFAULT_MEAN_WINDOW;
    kernel_text(&sized, sized_kernel, sizeof(sized_kernel));
    printf("  kernels of %d by %d cells: %s, grid %d x %d from (%d, %d) step (%d, %d)\n",
           SIZED_AXIAL_CELLS, SIZED_LATERAL_CELLS, sized_kernel, sized.nz, sized.nx, sized.z0,
           sized.x0, sized.dz, sized.dx);
  }
  printf("tracking: %s build, %d x %d grid from (%d, %d) step (%d, %d), strain %.3f, %.0f dB SNR\n",
         build_name(bmode), job.nz, job.nx, job.z0, job.x0, job.dz, job.dx, TRACKING_STRAIN,
         TRACKING_SNR_DB);
  for (int c = 0; c < TRACKING_CASES; c++) {
    make_frames(&job, tracking_cases[c].seed, tracking_cases[c].tz, tracking_cases[c].tx,
                TRACKING_STRAIN, TRACKING_SNR_DB);
    for (int i = 0; i < window_count(bmode); i++) {
      job.mean_window = window_at(bmode, i);
      int count = run_job(&job, NULL);
      case_hits[i][c] = add_tracking(&job, count, tracking_cases[c].tz, tracking_cases[c].tx,
                                     i == chosen, &tally[i]);
      if (i == chosen) {
        printf("  case %d: motion (%.1f, %.1f), %ld of %d within one sample\n", c,
               tracking_cases[c].tz, tracking_cases[c].tx, case_hits[i][c], count);
      }
    }
    if (bmode) {
      int count = run_job(&sized, NULL);
      long hits = add_tracking(&sized, count, tracking_cases[c].tz, tracking_cases[c].tx, 1,
                               &sized_tally);
      printf("  case %d: motion (%.1f, %.1f), %ld of %d within one sample with the sized kernels\n",
             c, tracking_cases[c].tz, tracking_cases[c].tx, hits, count);
    }
  }

  /* Sweep of the mean window */
  for (int i = 0; bmode && i < window_count(bmode); i++) {
    printf("  mean window %3d: within one sample %.4f (%ld misses of %ld), mean strain error "
           "%.4f points, hits by case",
           window_at(bmode, i), hit_fraction(&tally[i]), tally[i].kernels - tally[i].hits,
           tally[i].kernels, strain_error_points(&tally[i]));
    for (int c = 0; c < TRACKING_CASES; c++) {
      printf(" %ld", case_hits[i][c]);
    }
    printf("\n");
  }

  tracking_targets(bmode, "", &tally[chosen], kernel);
  if (bmode) {
    tracking_targets(bmode, "_sized", &sized_tally, sized_kernel);
  }
}

/* Invariants on one kernel */
static void check_kernel(int k, int n) {
  const ste_kernel_t *r = ste_model_kernel(k, n);
  if (r == NULL) {
    report_inconsistency("missing result", k, n);
    return;
  }
  int ncc[5] = {r->ncc, r->ncc_a_minus, r->ncc_a_plus, r->ncc_l_minus, r->ncc_l_plus};
  for (int i = 0; i < 5; i++) {
    if (ncc[i] < -32768 || ncc[i] > 32768) {
      report_inconsistency("NCC out of range", k, n);
    }
  }
  if (!r->exact) {
    report_inconsistency("peak is not the exact maximum", k, n);
  }
  if (r->offset_a < -127 || r->offset_a > 128 || r->offset_l < -127 || r->offset_l > 128) {
    report_inconsistency("offset outside (-0.5, 0.5]", k, n);
  }
  if (r->empty != (r->a_lo > r->a_hi || r->l_lo > r->l_hi)) {
    report_inconsistency("empty flag", k, n);
  }
  if (r->empty || r->zero) {
    if (r->ncc != 0 || r->u != 256 * r->ca || r->v != 256 * r->cl || r->edge != r->empty) {
      report_inconsistency("centre report", k, n);
    }
    return;
  }
  if (r->peak_a < r->a_lo || r->peak_a > r->a_hi || r->peak_l < r->l_lo || r->peak_l > r->l_hi) {
    report_inconsistency("peak outside the legal window", k, n);
  }
  int edge_a = r->peak_a == r->a_lo || r->peak_a == r->a_hi;
  int edge_l = r->peak_l == r->l_lo || r->peak_l == r->l_hi;
  if (r->edge != (edge_a || edge_l) || (edge_a && r->offset_a) || (edge_l && r->offset_l)) {
    report_inconsistency("edge flag or edge offset", k, n);
  }
  if (r->ncc != ste_ncc(r->c_peak, r->ek, r->e_peak)) {
    report_inconsistency("peak NCC", k, n);
  }

  /* Fixed and double geometry agree when the centres do */
  if (r->dbl.ca == r->ca && r->dbl.cl == r->cl &&
      (r->dbl.peak_a != r->peak_a || r->dbl.peak_l != r->peak_l)) {
    report_inconsistency("paths disagree on the peak at one centre", k, n);
  }
}

static void check_record(const ste_job_t *job, int k) {
  int n = job->levels - 1;
  const ste_kernel_t *r = ste_model_kernel(k, n);
  uint64_t record = ste_model_record(k);
  long long axial = (long long)r->u * (1 << job->level[n].dlog);
  axial = axial > 524287 ? 524287 : (axial < -524288 ? -524288 : axial);
  if (ste_record_disp_a(record) != axial || ste_record_ncc(record) != r->ncc ||
      ste_record_zero(record) != r->zero || ste_record_edge(record) != r->edge) {
    report_inconsistency("record fields", k, n);
  }
  if (ste_record_masked(record) && ste_record_strain(record) != 0) {
    report_inconsistency("masked strain not zero", k, n);
  }
  if (r->ncc < job->threshold && !ste_record_masked(record)) {
    report_inconsistency("strain of a kernel below the threshold", k, n);
  }
}

static void random_job(ste_rng_t *rng, ste_job_t *job) {
  memset(job, 0, sizeof(*job));
  job->bmode = ste_rng_range(rng, 0, 3) == 0;
  int sample_bytes = job->bmode ? 1 : 2;
  job->samples = ste_rng_range(rng, 8, ste_rng_range(rng, 0, 3) ? 600 : 3000);
  job->lines = ste_rng_range(rng, 1, ste_rng_range(rng, 0, 3) ? 24 : 80);
  job->stride = (uint32_t)(job->samples * sample_bytes + 2 * ste_rng_range(rng, 0, 40));
  job->frame_a = BASE_A + (uint64_t)(sample_bytes * ste_rng_range(rng, 0, 63));
  job->frame_b = BASE_B + (uint64_t)(sample_bytes * ste_rng_range(rng, 0, 63));
  job->result = BASE_RESULT;
  job->mean_window = job->bmode ? 16 << ste_rng_range(rng, 0, 4) : ste_rng_range(rng, 0, 511);
  job->nz = ste_rng_range(rng, 1, job->samples < 24 ? job->samples : 24);
  job->nx = ste_rng_range(rng, 1, job->lines < 12 ? job->lines : 12);
  job->dz = job->nz > 1 ? ste_rng_range(rng, 1, (job->samples - 1) / (job->nz - 1)) : ste_rng_range(rng, 0, 9);
  job->dx = job->nx > 1 ? ste_rng_range(rng, 1, (job->lines - 1) / (job->nx - 1)) : ste_rng_range(rng, 0, 3);
  job->z0 = ste_rng_range(rng, 0, job->samples - 1 - (job->nz - 1) * (job->nz > 1 ? job->dz : 0));
  job->x0 = ste_rng_range(rng, 0, job->lines - 1 - (job->nx - 1) * (job->nx > 1 ? job->dx : 0));
  job->levels = ste_rng_range(rng, 1, job->bmode ? 2 : 3);
  job->window = ste_rng_range(rng, 3, 31);
  job->threshold = ste_rng_range(rng, -32768, 32767) / (ste_rng_range(rng, 0, 1) ? 1 : 8);
  for (int n = 0; n < job->levels; n++) {
    ste_level_t *level = &job->level[n];
    level->ka = ste_rng_range(rng, 0, 3) ? ste_rng_range(rng, 8, 64) : ste_rng_range(rng, 8, 256);
    level->kl = ste_rng_range(rng, 0, 4) ? ste_rng_range(rng, 1, 7) : ste_rng_range(rng, 1, 15);
    level->dlog = ste_rng_range(rng, 0, 3);
    level->sa = ste_rng_range(rng, 0, 4) ? ste_rng_range(rng, 0, 20) : ste_rng_range(rng, 0, 64);
    level->sl = ste_rng_range(rng, 0, 8);
  }
}

/* Frames for a random job, speckle or a directed pattern */
static const char *random_frames(ste_rng_t *rng, const ste_job_t *job) {
  int seed = (int)(ste_rng_next(rng) & 0x7fffffff);
  int kind = ste_rng_range(rng, 0, 6);
  int line_bytes = job->samples * (job->bmode ? 1 : 2);
  ste_mem_clear();
  switch (kind) {
    case 0:
      ste_mem_fill_pattern(STE_PATTERN_RANDOM, seed, job->bmode, job->frame_a, (int)job->stride,
                           job->samples, job->lines, 0, 0, 0);
      ste_mem_fill_pattern(STE_PATTERN_RANDOM, seed + 1, job->bmode, job->frame_b,
                           (int)job->stride, job->samples, job->lines, 0, 0, 0);
      return "random";
    case 1:
      /* A zero rf level, or any bmode level, converts to zero */
      ste_mem_fill_pattern(STE_PATTERN_CONSTANT, 0, job->bmode, job->frame_a, (int)job->stride,
                           job->samples, job->lines,
                           ste_rng_range(rng, 0, 1) ? 0 : ste_rng_range(rng, 0, 255), 0, 0);
      ste_mem_fill_pattern(STE_PATTERN_CONSTANT, 0, job->bmode, job->frame_b, (int)job->stride,
                           job->samples, job->lines, ste_rng_range(rng, -200, 200), 0, 0);
      return "constant";
    case 2:
      ste_mem_fill_pattern(STE_PATTERN_RANDOM, seed, job->bmode, job->frame_a, (int)job->stride,
                           job->samples, job->lines, 300, 0, 0);
      ste_mem_copy_frame(job->frame_a, job->frame_b, (int)job->stride, line_bytes, job->lines);
      return "identical";
    default: {
      ste_speckle_t p;
      ste_speckle_defaults(&p);
      p.seed = (uint64_t)seed;
      p.bmode = job->bmode;
      p.base_a = job->frame_a;
      p.base_b = job->frame_b;
      p.stride = (int)job->stride;
      p.samples = job->samples;
      p.lines = job->lines;
      p.tz = (ste_rng_uniform(rng) - 0.5) * 30.0;
      p.tx = (ste_rng_uniform(rng) - 0.5) * 4.0;
      p.strain = (ste_rng_uniform(rng) - 0.5) * 0.05;
      p.snr_db = ste_rng_range(rng, 0, 1) ? 100.0 : ste_rng_range(rng, 0, 30);
      ste_speckle_generate(&p);

      /* Zero a band of samples and a strip of lines in frame B */
      if (kind >= 5) {
        int first = ste_rng_range(rng, 0, job->samples - 1);
        ste_mem_fill_pattern(STE_PATTERN_ZERO_SAMPLES, 0, job->bmode, job->frame_b,
                             (int)job->stride, job->samples, job->lines, 0, first,
                             ste_rng_range(rng, 1, job->samples - first));
        first = ste_rng_range(rng, 0, job->lines - 1);
        ste_mem_fill_pattern(STE_PATTERN_ZERO_LINES, 0, job->bmode, job->frame_b,
                             (int)job->stride, job->samples, job->lines, 0, first,
                             ste_rng_range(rng, 1, job->lines - first));
        if (kind == 6) {
          first = ste_rng_range(rng, 0, job->samples - 1);
          ste_mem_fill_pattern(STE_PATTERN_ZERO_SAMPLES, 0, job->bmode, job->frame_a,
                               (int)job->stride, job->samples, job->lines, 0, first,
                               ste_rng_range(rng, 1, job->samples - first));
          return "speckle with zero bands in both frames";
        }
        return "speckle with zero band";
      }
      return "speckle";
    }
  }
}

/* Comparator and NCC arithmetic at full width */
static void check_arithmetic(ste_rng_t *rng, int count) {
  int compare_faults = 0, ncc_faults = 0;
  double worst = 0.0;
  for (int i = 0; i < count; i++) {
    int64_t c_max = (int64_t)1 << ste_rng_range(rng, 1, 44);
    int64_t e_max = (int64_t)1 << ste_rng_range(rng, 1, 42);
    int64_t cx = (int64_t)(ste_rng_next(rng) % (uint64_t)(2 * c_max)) - c_max;
    int64_t ex = (int64_t)(ste_rng_next(rng) % (uint64_t)e_max) * ste_rng_range(rng, 0, 7) / 7;
    int64_t cy = ste_rng_range(rng, 0, 3) ? (int64_t)(ste_rng_next(rng) % (uint64_t)(2 * c_max)) - c_max : cx;
    int64_t ey = ste_rng_range(rng, 0, 3) ? (int64_t)(ste_rng_next(rng) % (uint64_t)e_max) : ex;

    /* Scale one pair to force exact ties */
    if (ste_rng_range(rng, 0, 7) == 0 && ex < ((int64_t)1 << 40)) {
      cy = cx * 2;
      ey = ex * 4;
    }
    if (ste_score_compare(cx, ex, cy, ey) != ste_score_compare_reference(cx, ex, cy, ey) ||
        ste_score_compare(cx, ex, cy, ey) != -ste_score_compare(cy, ey, cx, ex)) {
      compare_faults++;
    }

    /* NCC of a consistent triple against the double value */
    int64_t ek = ex > 0 ? ex : 1;
    int64_t e = ey > 0 ? ey : 1;
    double bound = sqrt((double)ek * (double)e);
    int64_t c = (int64_t)((ste_rng_uniform(rng) * 2.0 - 1.0) * bound);
    double exact = (double)c / bound * 32768.0;
    double error = fabs(ste_ncc(c, ek, e) - (exact > 32767.0 ? 32767.0 : exact));
    worst = error > worst ? error : worst;
    if (error > 1.0) {
      ncc_faults++;
    }
  }
  printf("  arithmetic: %d comparisons, %d compare faults, NCC worst error %.3f LSB, %d over 1 LSB\n",
         count, compare_faults, worst, ncc_faults);
  inconsistencies += compare_faults + ncc_faults;
}

/* Entry rule 13 over every mean window value, and the field's round trip */
static void check_mean_window_rule(void) {
  int faults = 0;
  for (int bmode = 0; bmode <= 1; bmode++) {
    ste_job_t job, decoded;
    unsigned int regs[STE_REG_WORDS];
    reference_job(&job, bmode);
    for (int window = 0; window < 512; window++) {
      int legal = window >= 16 && window <= 256 && (window & (window - 1)) == 0;
      job.mean_window = window;
      faults += ste_job_entry(&job, bmode, 0) != (bmode && !legal ? STE_ENTRY_MEAN_WINDOW : 0);
      ste_job_encode(&job, regs);
      ste_job_decode(regs, &decoded);
      faults += decoded.mean_window != window;
    }

    /* An earlier rule wins */
    job.mean_window = 24;
    job.window = 2;
    faults += ste_job_entry(&job, bmode, 0) != STE_ENTRY_STRAIN;
  }
  printf("  entry: mean window rule over 0 to 511 in both builds, %d faults\n", faults);
  inconsistencies += faults;
}

static void selftest(int jobs, uint64_t seed) {
  ste_rng_t rng;
  ste_rng_seed(&rng, seed);
  printf("selftest: %d random jobs from seed %llu\n", jobs, (unsigned long long)seed);
  check_arithmetic(&rng, 200000);
  check_mean_window_rule();
  long kernels = 0, searched = 0, empty = 0, zero = 0, edge = 0;
  for (int i = 0; i < jobs; i++) {
    ste_job_t job;
    random_job(&rng, &job);
    const char *frames = random_frames(&rng, &job);
    int entry = ste_job_entry(&job, job.bmode, 0);
    if (entry != STE_ENTRY_OK) {
      printf("  job %d: generator made a job with entry code %d\n", i, entry);
      inconsistencies++;
      continue;
    }
    int before = inconsistencies;
    int count = run_job(&job, NULL);
    for (int n = 0; n < job.levels; n++) {
      for (int k = 0; k < count; k++) {
        const ste_kernel_t *r = ste_model_kernel(k, n);
        check_kernel(k, n);
        kernels++;
        searched += r->searched;
        empty += r->empty;
        zero += r->zero;
        edge += r->edge;
      }
    }
    for (int k = 0; k < count; k++) {
      check_record(&job, k);
    }
    if ((i + 1) % 50 == 0 || inconsistencies != before) {
      printf("  job %d: %s %d x %d, %d levels, %s frames, %d kernels%s\n", i,
             job.bmode ? "bmode" : "rf", job.lines, job.samples, job.levels, frames, count,
             inconsistencies != before ? ", FAILED" : "");
    }
  }
  printf("  kernel results %ld: searched %ld, empty %ld, zero energy %ld, edge %ld\n", kernels,
         searched, empty, zero, edge);
  printf("  invariants: %s (%d inconsistencies)\n", verdict(inconsistencies == 0), inconsistencies);
}

/* Dump frames and double NCC maps of one build for the scipy cross-check */
static int crosscheck_build(const char *directory, uint64_t seed, int bmode) {
  const char *prefix = build_name(bmode);
  ste_job_t job;
  memset(&job, 0, sizeof(job));
  job.frame_a = BASE_A;
  job.frame_b = BASE_B;
  job.result = BASE_RESULT;
  job.bmode = bmode;
  job.samples = 512;
  job.lines = 32;
  job.stride = bmode ? 512 : 1024;
  job.z0 = 8;
  job.dz = 71;
  job.nz = 8;
  job.x0 = 1;
  job.dx = 6;
  job.nx = 6;
  job.levels = 2;
  job.window = 5;
  job.mean_window = DEFAULT_MEAN_WINDOW;
  job.level[0] = (ste_level_t){16, 3, 2, 8, 2};
  job.level[1] = (ste_level_t){32, 5, 0, 4, 1};
  printf("crosscheck: %s build, frames 32 x 512, seed %llu, two levels\n", prefix,
         (unsigned long long)seed);
  make_frames(&job, seed, 3.4, 0.7, -0.01, 30.0);
  run_job(&job, NULL);

  char path[1024];
  for (int n = 0; n < job.levels; n++) {
    for (int frame = 0; frame < 2; frame++) {
      snprintf(path, sizeof(path), "%s/%s_level%d_%c.bin", directory, prefix, n, frame ? 'b' : 'a');
      FILE *f = fopen(path, "wb");
      if (f == NULL) {
        printf("  cannot write %s\n", path);
        return 1;
      }
      for (int x = 0; x < job.lines; x++) {
        int length;
        const int16_t *line = ste_model_level_line(frame, n, x, &length);
        fwrite(line, sizeof(int16_t), (size_t)length, f);
      }
      fclose(f);
    }
  }

  /* Envelope bytes, from which the script rebuilds the input samples */
  for (int frame = 0; bmode && frame < 2; frame++) {
    snprintf(path, sizeof(path), "%s/%s_envelope_%c.bin", directory, prefix, frame ? 'b' : 'a');
    FILE *f = fopen(path, "wb");
    if (f == NULL) {
      printf("  cannot write %s\n", path);
      return 1;
    }
    uint8_t *line = (uint8_t *)malloc((size_t)job.samples);
    for (int x = 0; x < job.lines; x++) {
      ste_mem_read_bytes((frame ? job.frame_b : job.frame_a) + (uint64_t)x * job.stride, line,
                         (size_t)job.samples);
      fwrite(line, 1, (size_t)job.samples, f);
    }
    free(line);
    fclose(f);
  }

  /* Input samples of every mean window, frame A */
  for (int i = 0; bmode && i < MEAN_WINDOWS; i++) {
    ste_job_t sweep = job;
    sweep.mean_window = mean_windows[i];
    run_job(&sweep, NULL);
    snprintf(path, sizeof(path), "%s/%s_input%d_a.bin", directory, prefix, mean_windows[i]);
    FILE *f = fopen(path, "wb");
    if (f == NULL) {
      printf("  cannot write %s\n", path);
      return 1;
    }
    for (int x = 0; x < job.lines; x++) {
      int length;
      const int16_t *line = ste_model_level_line(0, job.levels - 1, x, &length);
      fwrite(line, sizeof(int16_t), (size_t)length, f);
    }
    fclose(f);
  }
  run_job(&job, NULL);

  snprintf(path, sizeof(path), "%s/%s_kernels.txt", directory, prefix);
  FILE *f = fopen(path, "w");
  if (f == NULL) {
    printf("  cannot write %s\n", path);
    return 1;
  }
  fprintf(f, "lines %d", job.lines);
  for (int n = 0; n < job.levels; n++) {
    int length;
    ste_model_level_line(0, n, 0, &length);
    fprintf(f, " length%d %d dlog%d %d", n, length, n, job.level[n].dlog);
  }
  fprintf(f, " mean_window %d\n", bmode ? job.mean_window : 0);
  static double map[(2 * 64 + 1) * (2 * 8 + 1)];
  int written = 0;
  for (int n = 0; n < job.levels; n++) {
    for (int k = 0; k < ste_model_kernels(); k += 5) {
      const ste_kernel_t *r = ste_model_kernel(k, n);
      int count = ste_model_double_ncc_map(k, n, map, (int)(sizeof(map) / sizeof(map[0])));
      if (count <= 0) {
        continue;
      }
      fprintf(f, "%d %d %d %d %d %d %d %d %d %d %d %d %.17g", n, k, r->za0c, r->xl0c,
              r->za1c - r->za0c + 1, r->xl1c - r->xl0c + 1, r->dbl.ca, r->dbl.cl, r->dbl.a_lo,
              r->dbl.a_hi, r->dbl.l_lo, r->dbl.l_hi, r->dbl.ncc);
      for (int i = 0; i < count; i++) {
        fprintf(f, " %.17g", map[i]);
      }
      fprintf(f, "\n");
      written++;
    }
  }
  fclose(f);
  printf("  wrote %d kernels to %s\n", written, path);
  return 0;
}

int main(int argc, char **argv) {
  const char *mode = argc > 1 ? argv[1] : "all";
  for (int bmode = 0; bmode <= 1; bmode++) {
    if (strcmp(mode, "all") == 0 || strcmp(mode, "accuracy") == 0) {
      accuracy(bmode);
    }
    if (strcmp(mode, "all") == 0 || strcmp(mode, "tracking") == 0) {
      tracking(bmode);
    }
  }
  if (strcmp(mode, "speckle") == 0) {
    ste_job_t job;
    double axial, lateral;
    char kernel[96];
    reference_job(&job, 1);
    speckle_cell(1, &axial, &lateral);
    sized_levels(&job, axial, lateral);
    kernel_text(&job, kernel, sizeof(kernel));
    printf("  kernels of %d by %d cells: %s\n", SIZED_AXIAL_CELLS, SIZED_LATERAL_CELLS, kernel);
  }
  if (strcmp(mode, "selftest") == 0) {
    selftest(argc > 2 ? atoi(argv[2]) : 300, argc > 3 ? strtoull(argv[3], NULL, 0) : 1);
  }
  if (strcmp(mode, "crosscheck") == 0) {
    if (argc < 3) {
      fprintf(stderr, "usage: model_check crosscheck DIRECTORY [SEED]\n");
      return 2;
    }
    uint64_t seed = argc > 3 ? strtoull(argv[3], NULL, 0) : 5;
    if (crosscheck_build(argv[2], seed, 0) || crosscheck_build(argv[2], seed, 1)) {
      return 1;
    }
  }
  if (strcmp(mode, "all") && strcmp(mode, "accuracy") && strcmp(mode, "tracking") &&
      strcmp(mode, "speckle") && strcmp(mode, "selftest") && strcmp(mode, "crosscheck")) {
    fprintf(stderr, "usage: model_check [all | accuracy | tracking | speckle | "
                    "selftest [JOBS [SEED]] | crosscheck DIRECTORY [SEED]]\n");
    return 2;
  }

  inconsistencies += ste_model_errors();
  if (inconsistencies) {
    printf("model_check: %d internal inconsistencies\n", inconsistencies);
    return 1;
  }
  return 0;
}
