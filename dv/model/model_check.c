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

static int inconsistencies;

static const char *verdict(int pass) { return pass ? "PASS" : "MISS"; }

static void report_inconsistency(const char *what, int k, int level) {
  inconsistencies++;
  if (inconsistencies <= 20) {
    printf("  inconsistency: %s (kernel %d, level %d)\n", what, k, level);
  }
}

static const char *build_name(int bmode) { return bmode ? "bmode" : "rf"; }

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

/* Subtract the mean envelope level of frame A, so the bmode samples have no large constant part */
static void mean_offset(ste_job_t *job) {
  if (!job->bmode) {
    return;
  }
  uint8_t *line = (uint8_t *)malloc((size_t)job->samples);
  uint64_t sum = 0;
  for (int x = 0; x < job->lines; x++) {
    ste_mem_read_bytes(job->frame_a + (uint64_t)x * job->stride, line, (size_t)job->samples);
    for (int z = 0; z < job->samples; z++) {
      sum += line[z];
    }
  }
  free(line);
  job->offset = (int)(sum / ((uint64_t)job->lines * (uint64_t)job->samples));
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
  int status = ste_speckle_generate(&p);
  mean_offset(job);
  return status;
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

/* Fixed point against the double path */
static void accuracy(int bmode) {
  static const struct {
    uint64_t seed;
    double tz, tx, strain;
  } cases[] = {{11, 12.3, 0.6, -0.01}, {12, -7.8, -1.3, -0.02}, {13, 25.1, 2.2, 0.005}};
  double sum_a = 0.0, sum_l = 0.0, worst_ncc = 0.0;
  long count = 0, peaks_differ = 0;

  printf("accuracy: %s build, fixed point against the double path, reference job%s, 20 dB SNR\n",
         build_name(bmode), bmode ? " without its middle level, envelope samples" : "");
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    ste_job_t job;
    double seconds;
    reference_job(&job, bmode);
    make_frames(&job, cases[c].seed, cases[c].tz, cases[c].tx, cases[c].strain, 20.0);
    int kernels = run_job(&job, &seconds);
    printf("  case %zu: motion (%.2f, %.2f), strain %.3f, %d kernels, offset %d, model %.2f s\n", c,
           cases[c].tz, cases[c].tx, cases[c].strain, kernels, job.offset, seconds);
    for (int k = 0; k < kernels; k++) {
      uint64_t r = ste_model_record(k);
      const ste_kernel_t *fine = ste_model_kernel(k, job.levels - 1);
      double ea = ste_record_disp_a(r) / 256.0 - ste_model_double_disp_a(k);
      double el = ste_record_disp_l(r) / 256.0 - ste_model_double_disp_l(k);
      double en = fabs(ste_record_ncc(r) / 32768.0 - ste_model_double_ncc(k));
      sum_a += ea * ea;
      sum_l += el * el;
      worst_ncc = en > worst_ncc ? en : worst_ncc;
      peaks_differ += fine->ca + fine->peak_a != fine->dbl.ca + fine->dbl.peak_a ||
                      fine->cl + fine->peak_l != fine->dbl.cl + fine->dbl.peak_l;
      count++;
    }
  }
  double rms_a = sqrt(sum_a / count);
  double rms_l = sqrt(sum_l / count);
  printf("  kernels %ld, integer peak differs in %ld\n", count, peaks_differ);
  printf("  axial displacement RMS    %.5f sample, target <= %.2f: %s\n", rms_a,
         ACCURACY_RMS_TARGET, verdict(rms_a <= ACCURACY_RMS_TARGET));
  printf("  lateral displacement RMS  %.5f line, target <= %.2f: %s\n", rms_l,
         ACCURACY_RMS_TARGET, verdict(rms_l <= ACCURACY_RMS_TARGET));
  printf("  peak NCC max error        %.7f, target <= %.7f: %s\n", worst_ncc,
         ACCURACY_NCC_TARGET, verdict(worst_ncc <= ACCURACY_NCC_TARGET));
}

/* Tracking against the known motion */
static void tracking(int bmode) {
  static const struct {
    uint64_t seed;
    double tz, tx;
  } cases[] = {{21, 40.0, 3.0},  {22, -40.0, -3.0}, {23, 40.0, -3.0}, {24, -40.0, 3.0},
               {25, 23.7, 1.4},  {26, -11.2, -2.6}, {27, 0.0, 0.0}};
  const double strain = -0.02;
  const double snr_db = 20.0;
  long kernels = 0, hits = 0, strain_count = 0;
  double strain_sum = 0.0;

  /* Keep every true match inside the frame */
  ste_job_t job;
  reference_job(&job, bmode);
  double z_ref = job.samples / 2.0;
  double largest_axial = 40.0 + fabs(strain) * z_ref;
  double largest_lateral = 3.0;
  int half_axial = 0, half_lateral = 0;
  for (int n = 0; n < job.levels; n++) {
    int half = (job.level[n].ka << job.level[n].dlog) / 2;
    half_axial = half > half_axial ? half : half_axial;
    half_lateral = job.level[n].kl / 2 > half_lateral ? job.level[n].kl / 2 : half_lateral;
  }
  int margin_z = (int)ceil(largest_axial) + half_axial;
  int margin_x = (int)ceil(largest_lateral) + half_lateral;
  job.z0 = margin_z;
  job.dz = (job.samples - 1 - 2 * margin_z) / (job.nz - 1);
  job.x0 = margin_x;
  job.dx = 2;
  job.nx = (job.lines - 1 - 2 * margin_x) / job.dx + 1;

  printf("tracking: %s build, %d x %d grid from (%d, %d) step (%d, %d), strain %.3f, %.0f dB SNR\n",
         build_name(bmode), job.nz, job.nx, job.z0, job.x0, job.dz, job.dx, strain, snr_db);
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    make_frames(&job, cases[c].seed, cases[c].tz, cases[c].tx, strain, snr_db);
    int count = run_job(&job, NULL);
    int case_hits = 0;
    for (int k = 0; k < count; k++) {
      int iz = k % job.nz;
      int ix = k / job.nz;
      int z = job.z0 + iz * job.dz;
      uint64_t r = ste_model_record(k);
      double truth_a = cases[c].tz + strain * (z - z_ref);
      double error_a = ste_record_disp_a(r) / 256.0 - truth_a;
      double error_l = ste_record_disp_l(r) / 256.0 - cases[c].tx;
      if (fabs(error_a) <= 1.0 && fabs(error_l) <= 1.0) {
        case_hits++;
      } else {
        printf("  miss: motion (%.1f, %.1f) kernel %d (iz %d, ix %d): axial error %.2f, lateral "
               "error %.2f, NCC %.3f, flags %d%d%d\n",
               cases[c].tz, cases[c].tx, k, iz, ix, error_a, error_l, ste_record_ncc(r) / 32768.0,
               ste_record_zero(r), ste_record_edge(r), ste_record_masked(r));
      }
      if (!ste_record_masked(r)) {
        strain_sum += ste_record_strain(r) / 4096.0;
        strain_count++;
      }
    }
    printf("  case %zu: motion (%.1f, %.1f), offset %d, %d of %d within one sample\n", c, cases[c].tz,
           cases[c].tx, job.offset, case_hits, count);
    hits += case_hits;
    kernels += count;
  }

  double fraction = kernels ? (double)hits / kernels : 0.0;
  double mean_strain = strain_count ? strain_sum / strain_count : 0.0;
  double strain_error = fabs(mean_strain - strain);
  printf("  kernels within one sample %.4f (%ld misses of %ld), target >= %.2f: %s\n", fraction,
         kernels - hits, kernels, TRACKING_HIT_TARGET, verdict(fraction >= TRACKING_HIT_TARGET));
  printf("  mean strain %.6f over %ld kernels, truth %.6f, error %.4f points, target <= %.1f: %s\n",
         mean_strain, strain_count, strain, 100.0 * strain_error, 100.0 * TRACKING_STRAIN_TARGET,
         verdict(strain_count > 0 && strain_error <= TRACKING_STRAIN_TARGET));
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
  job->offset = ste_rng_range(rng, 0, 255);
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
      /* A level at the bmode offset converts to zero */
      ste_mem_fill_pattern(STE_PATTERN_CONSTANT, 0, job->bmode, job->frame_a, (int)job->stride,
                           job->samples, job->lines,
                           ste_rng_range(rng, 0, 1) ? (job->bmode ? job->offset : 0)
                                                    : ste_rng_range(rng, 0, 255),
                           0, 0);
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

static void selftest(int jobs, uint64_t seed) {
  ste_rng_t rng;
  ste_rng_seed(&rng, seed);
  printf("selftest: %d random jobs from seed %llu\n", jobs, (unsigned long long)seed);
  check_arithmetic(&rng, 200000);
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

/* Dump frames and double NCC maps for the scipy cross-check */
static int crosscheck(const char *directory, uint64_t seed) {
  ste_job_t job;
  memset(&job, 0, sizeof(job));
  job.frame_a = BASE_A;
  job.frame_b = BASE_B;
  job.result = BASE_RESULT;
  job.samples = 512;
  job.lines = 32;
  job.stride = 1024;
  job.z0 = 8;
  job.dz = 71;
  job.nz = 8;
  job.x0 = 1;
  job.dx = 6;
  job.nx = 6;
  job.levels = 2;
  job.window = 5;
  job.level[0] = (ste_level_t){16, 3, 2, 8, 2};
  job.level[1] = (ste_level_t){32, 5, 0, 4, 1};
  printf("crosscheck: frames 32 x 512, seed %llu, two levels\n", (unsigned long long)seed);
  make_frames(&job, seed, 3.4, 0.7, -0.01, 30.0);
  run_job(&job, NULL);

  char path[1024];
  for (int n = 0; n < job.levels; n++) {
    for (int frame = 0; frame < 2; frame++) {
      snprintf(path, sizeof(path), "%s/level%d_%c.bin", directory, n, frame ? 'b' : 'a');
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

  snprintf(path, sizeof(path), "%s/kernels.txt", directory);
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
  fprintf(f, "\n");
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
  if (strcmp(mode, "selftest") == 0) {
    selftest(argc > 2 ? atoi(argv[2]) : 300, argc > 3 ? strtoull(argv[3], NULL, 0) : 1);
  }
  if (strcmp(mode, "crosscheck") == 0) {
    if (argc < 3) {
      fprintf(stderr, "usage: model_check crosscheck DIRECTORY [SEED]\n");
      return 2;
    }
    if (crosscheck(argv[2], argc > 3 ? strtoull(argv[3], NULL, 0) : 5)) {
      return 1;
    }
  }
  if (strcmp(mode, "all") && strcmp(mode, "accuracy") && strcmp(mode, "tracking") &&
      strcmp(mode, "selftest") && strcmp(mode, "crosscheck")) {
    fprintf(stderr, "usage: model_check [all | accuracy | tracking | selftest [JOBS [SEED]] | "
                    "crosscheck DIRECTORY [SEED]]\n");
    return 2;
  }

  inconsistencies += ste_model_errors();
  if (inconsistencies) {
    printf("model_check: %d internal inconsistencies\n", inconsistencies);
    return 1;
  }
  return 0;
}
