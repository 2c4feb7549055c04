/* Beamformer model accuracy check */
#define _POSIX_C_SOURCE 200809L

#include <errno.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>

#include "ill_pwb_chan.h"
#include "ill_pwb_model.h"

#define PI 3.14159265358979323846
#define CH_BASE 0x0100000000ull
#define OUT_BASE 0x0200000000ull
#define ACCURACY_TARGET_DB 40.0
#define POINT_TARGET_DB 0.1
#define POINT_COLUMN_REACH 3
#define POINT_ROW_REACH 8
#define CROSSCHECK_ANGLES 2

typedef struct {
  const char *name;
  int angles;
  double theta[PWB_MAX_ANGLES];
  double period;
  int pitch16;
  int q;
  int x_first16;
  int columns;
  int first_row;
  int rows;
  int samples;
  int t0;
  int fnum16;
  int amin;
  int speckle;
  const pwb_target_t *targets;
  int target_count;
} job_t;

typedef struct {
  pwb_flat_t flat;
  uint8_t *bytes;
  pwb_desc_t desc;
  uint8_t image[PWB_DESC_BYTES];
} setup_t;

static int failures;
static int targets_met;
static int targets_missed;

static const char *verdict(int pass) {
  if (pass) {
    targets_met++;
  } else {
    targets_missed++;
  }
  return pass ? "PASS" : "MISS";
}

static void hann_apodization(uint8_t *apod) {
  for (int j = 0; j < PWB_APOD_ENTRIES; j++) {
    apod[j] = (uint8_t)floor(255.0 * 0.5 * (1.0 + cos(PI * j / PWB_APOD_ENTRIES)) + 0.5);
  }
}

/* Generate the channel data and describe the job */
static int setup(const job_t *job, int shift, setup_t *s) {
  memset(s, 0, sizeof(*s));
  size_t line_stride = (size_t)job->samples;
  size_t angle_stride = line_stride * PWB_ELEMENTS;
  size_t size = 2 * angle_stride * (size_t)job->angles;
  s->bytes = (uint8_t *)malloc(size);
  if (s->bytes == NULL) {
    return -1;
  }
  s->flat.base = CH_BASE;
  s->flat.data = s->bytes;
  s->flat.size = size;

  pwb_chan_t chan;
  pwb_chan_defaults(&chan);
  chan.seed = 11;
  chan.pitch16 = job->pitch16;
  chan.angles = job->angles;
  memcpy(chan.theta, job->theta, sizeof(chan.theta));
  chan.samples = job->samples;
  chan.t0 = job->t0;
  chan.period = job->period;
  chan.targets = job->targets;
  chan.target_count = job->target_count;
  chan.speckle_count = job->speckle;
  chan.speckle_x[0] = -20.0;
  chan.speckle_x[1] = 127.0 * job->pitch16 / 16.0 + 20.0;
  chan.speckle_z[0] = job->first_row / 2.0 - 10.0;
  chan.speckle_z[1] = (job->first_row + job->rows) / 2.0 + 10.0;
  if (pwb_chan_generate(&chan, (int16_t *)(void *)s->bytes, line_stride, angle_stride, NULL) != 0) {
    return -1;
  }

  pwb_desc_t *d = &s->desc;
  d->tag = 0x5057;
  d->angles = job->angles;
  d->q = job->q;
  d->shift = shift;
  d->ch_base = CH_BASE;
  d->ch_line_stride = (uint32_t)(2 * line_stride);
  d->ch_angle_stride = (uint32_t)(2 * angle_stride);
  d->samples = job->samples;
  d->t0 = job->t0;
  d->pitch16 = job->pitch16;
  d->x_first16 = job->x_first16;
  d->columns = job->columns;
  d->first_row = job->first_row;
  d->rows = job->rows;
  d->fnum16 = job->fnum16;
  d->amin = job->amin;
  d->out_base = OUT_BASE;
  d->out_stride = (uint32_t)(2 * job->rows);
  hann_apodization(d->apod);
  for (int a = 0; a < job->angles; a++) {
    pwb_tx_fields_t fields;
    pwb_chan_tx_fields(job->theta[a], job->pitch16, job->q, job->x_first16, &fields);
    d->origin[a] = fields.origin;
    d->row_a[a] = fields.row;
    d->col_a[a] = fields.column;
  }
  pwb_desc_encode(d, s->image);
  return 0;
}

static int run(setup_t *s, int shift, int exact, pwb_result_t *result) {
  pwb_memory_t memory = {pwb_flat_read, &s->flat};
  s->desc.shift = shift;
  pwb_desc_encode(&s->desc, s->image);
  int code = pwb_model_run(s->image, &memory, exact, result);
  if (code != PWB_CODE_DONE) {
    printf("  model returned code %d\n", code);
    failures++;
    return -1;
  }
  return 0;
}

/* Smallest shift that keeps every pixel inside 16 bits */
static int fitting_shift(const pwb_result_t *result, size_t pixels) {
  int32_t largest = 0;
  for (size_t p = 0; p < pixels; p++) {
    int32_t magnitude = result->acc[p] < 0 ? -result->acc[p] : result->acc[p];
    if (magnitude > largest) largest = magnitude;
  }
  int shift = 0;
  while (shift < 15 && ((largest + (1 << shift >> 1)) >> shift) > 32767) {
    shift++;
  }
  return shift;
}

static void report_plan(const pwb_result_t *result) {
  const pwb_plan_t *plan = &result->plan;
  printf("  %d passes, %d bands, first band %d rows, saturated %ld, taps outside their half %ld\n",
         plan->passes, plan->count, plan->band[0].rows, result->saturated, result->outside_half);
  if (result->outside_half != 0) {
    printf("  FAIL an in-aperture tap read outside its band's half\n");
    failures++;
  }
}

static void accuracy_case(const job_t *job) {
  setup_t s;
  pwb_result_t result;
  printf("accuracy %s: %d angles, %.0f samples per period, %d speckle scatterers, %d x %d pixels\n",
         job->name, job->angles, job->period, job->speckle, job->columns, job->rows);
  if (setup(job, 0, &s) != 0 || run(&s, 0, 0, &result) != 0) {
    printf("  setup failed\n");
    failures++;
    free(s.bytes);
    return;
  }
  size_t pixels = (size_t)job->columns * (size_t)job->rows;
  int shift = fitting_shift(&result, pixels);
  pwb_result_free(&result);

  printf("  running both paths with output shift %d\n", shift);
  if (run(&s, shift, 1, &result) != 0) {
    free(s.bytes);
    return;
  }
  report_plan(&result);
  double scale = ldexp(1.0, -shift);
  double out_power = 0.0;
  double error_power = 0.0;
  for (size_t p = 0; p < pixels; p++) {
    double error = result.out[p] - result.exact[p] * scale;
    out_power += (double)result.out[p] * result.out[p];
    error_power += error * error;
  }
  double db = 10.0 * log10(out_power / error_power);
  printf("  output RMS %.1f, error RMS %.3f\n", sqrt(out_power / pixels), sqrt(error_power / pixels));
  printf("target: pwb_accuracy_db_%s pwb %.1f >= %.0f %s\n", job->name, db, ACCURACY_TARGET_DB,
         verdict(db >= ACCURACY_TARGET_DB));
  pwb_result_free(&result);
  free(s.bytes);
}

static void peak_near(const pwb_result_t *result, const double *values, double scale, int column,
                      int row, int *peak_column, int *peak_row, double *peak) {
  const pwb_desc_t *d = &result->desc;
  *peak = -1.0;
  for (int c = column - POINT_COLUMN_REACH; c <= column + POINT_COLUMN_REACH; c++) {
    for (int r = row - POINT_ROW_REACH; r <= row + POINT_ROW_REACH; r++) {
      if (c < 0 || c >= d->columns || r < 0 || r >= d->rows) {
        continue;
      }
      size_t p = (size_t)c * (size_t)d->rows + (size_t)r;
      double value = fabs(values ? values[p] * scale : (double)result->out[p]);
      if (value > *peak) {
        *peak = value;
        *peak_column = c;
        *peak_row = r + d->first_row;
      }
    }
  }
}

static void point_case(const job_t *job) {
  setup_t s;
  pwb_result_t result;
  printf("point %s: %d targets, angle %.1f, %.0f samples per period\n", job->name,
         job->target_count, job->theta[0], job->period);
  if (setup(job, 0, &s) != 0 || run(&s, 0, 0, &result) != 0) {
    printf("  setup failed\n");
    failures++;
    free(s.bytes);
    return;
  }
  int shift = fitting_shift(&result, (size_t)job->columns * (size_t)job->rows);
  pwb_result_free(&result);
  if (run(&s, shift, 1, &result) != 0) {
    free(s.bytes);
    return;
  }
  report_plan(&result);

  double scale = ldexp(1.0, -shift);
  double column_pitch = job->pitch16 / 16.0 / job->q;
  for (int t = 0; t < job->target_count; t++) {
    const pwb_target_t *target = &job->targets[t];
    int column = (int)floor((target->x - job->x_first16 / 16.0) / column_pitch + 0.5);
    int row = (int)floor(2.0 * target->z + 0.5) - job->first_row;
    int fixed_column = 0, fixed_row = 0, exact_column = 0, exact_row = 0;
    double fixed_peak, exact_peak;
    peak_near(&result, NULL, scale, column, row, &fixed_column, &fixed_row, &fixed_peak);
    peak_near(&result, result.exact, scale, column, row, &exact_column, &exact_row, &exact_peak);
    double db = 20.0 * log10(fixed_peak / exact_peak);
    int distance = abs(fixed_column - exact_column) + abs(fixed_row - exact_row);
    printf("  target (%.0f, %.0f) at pixel (%d, %d): fixed peak %.0f at (%d, %d), "
           "double peak %.1f at (%d, %d)\n",
           target->x, target->z, column, row + job->first_row, fixed_peak, fixed_column,
           fixed_row, exact_peak, exact_column, exact_row);
    printf("target: pwb_point_pixel_%s_%d pwb %d <= 0 %s\n", job->name, t, distance,
           verdict(distance == 0));
    printf("target: pwb_point_db_%s_%d pwb %.3f <= %.1f %s\n", job->name, t, fabs(db),
           POINT_TARGET_DB, verdict(fabs(db) <= POINT_TARGET_DB));
  }
  pwb_result_free(&result);
  free(s.bytes);
}

static int write_file(const char *folder, const char *name, const void *data, size_t size) {
  char path[1024];
  snprintf(path, sizeof(path), "%s/%s", folder, name);
  FILE *file = fopen(path, "wb");
  if (file == NULL || fwrite(data, 1, size, file) != size) {
    printf("  cannot write %s\n", path);
    if (file) fclose(file);
    return -1;
  }
  fclose(file);
  return 0;
}

/* Write a small job's inputs, outputs and plan for the independent check */
static void dump_case(const job_t *job, const char *folder) {
  setup_t s;
  pwb_result_t result;
  printf("dump %s: %d angles, %d x %d pixels into %s\n", job->name, job->angles, job->columns,
         job->rows, folder);
  if (setup(job, 0, &s) != 0 || run(&s, 0, 0, &result) != 0) {
    printf("  setup failed\n");
    failures++;
    free(s.bytes);
    return;
  }

  /* Shift one short, so a few pixels saturate */
  size_t pixels = (size_t)job->columns * (size_t)job->rows;
  int shift = fitting_shift(&result, pixels);
  shift = shift > 0 ? shift - 1 : 0;
  pwb_result_free(&result);
  if (run(&s, shift, 1, &result) != 0) {
    free(s.bytes);
    return;
  }
  report_plan(&result);

  /* Store doubles and samples little-endian, column by column */
  uint8_t *exact = (uint8_t *)malloc(8 * pixels);
  uint8_t *fixed = (uint8_t *)malloc(2 * pixels);
  for (size_t p = 0; p < pixels && exact && fixed; p++) {
    uint64_t bits;
    memcpy(&bits, &result.exact[p], 8);
    for (int b = 0; b < 8; b++) {
      exact[8 * p + (size_t)b] = (uint8_t)(bits >> (8 * b));
    }
    fixed[2 * p] = (uint8_t)((uint16_t)result.out[p] & 0xFFu);
    fixed[2 * p + 1] = (uint8_t)((uint16_t)result.out[p] >> 8);
  }

  char summary[16384];
  int length = snprintf(summary, sizeof(summary), "saturated %ld\npasses %d\n", result.saturated,
                        result.plan.passes);
  for (int b = 0; b < result.plan.count && length < (int)sizeof(summary) - 256; b++) {
    const pwb_band_t *band = &result.plan.band[b];
    length += snprintf(summary + length, sizeof(summary) - (size_t)length, "band %d %d", band->row0,
                       band->rows);
    for (int a = 0; a < job->angles; a++) {
      length += snprintf(summary + length, sizeof(summary) - (size_t)length, " %lld %lld %lld",
                         (long long)band->klo[a], (long long)band->klo_c[a],
                         (long long)band->k_end[a]);
    }
    length += snprintf(summary + length, sizeof(summary) - (size_t)length, "\n");
  }

  if (exact == NULL || fixed == NULL ||
      write_file(folder, "descriptor.bin", s.image, PWB_DESC_BYTES) != 0 ||
      write_file(folder, "channels.bin", s.bytes, s.flat.size) != 0 ||
      write_file(folder, "exact.bin", exact, 8 * pixels) != 0 ||
      write_file(folder, "fixed.bin", fixed, 2 * pixels) != 0 ||
      write_file(folder, "result.txt", summary, (size_t)length) != 0) {
    failures++;
  }
  free(exact);
  free(fixed);
  pwb_result_free(&result);
  free(s.bytes);
}

/* One legal job, then one broken field for each entry rule */
static void entry_cases(void) {
  pwb_desc_t base;
  memset(&base, 0, sizeof(base));
  base.angles = 2;
  base.q = 2;
  base.ch_base = CH_BASE;
  base.ch_line_stride = 4096;
  base.ch_angle_stride = 128 * 4096;
  base.samples = 2048;
  base.pitch16 = 32;
  base.x_first16 = 64;
  base.columns = 200;
  base.first_row = 100;
  base.rows = 1000;
  base.fnum16 = 32;
  base.amin = 4;
  base.out_base = OUT_BASE;
  base.out_stride = 2000;
  hann_apodization(base.apod);
  for (int a = 0; a < base.angles; a++) {
    pwb_tx_fields_t fields;
    pwb_chan_tx_fields(a ? 10.0 : -10.0, base.pitch16, base.q, base.x_first16, &fields);
    base.origin[a] = fields.origin;
    base.row_a[a] = fields.row;
    base.col_a[a] = fields.column;
  }

  pwb_desc_t d[13];
  for (int code = 0; code <= 12; code++) {
    d[code] = base;
  }
  d[1].angles = 17;
  d[2].samples = 8193;
  d[3].out_stride = 2001;
  d[4].pitch16 = 33;
  d[5].x_first16 = 127 * 32 - 199 * 16 + 2;
  d[6].first_row = 7200;
  d[7].amin = 65;
  d[8].out_stride = 1998;
  d[9].ch_base = (1ull << 40) - 128 * 4096 * 2 + 2;
  d[10].row_a[1] = (32 << 16) + 1;
  d[11].col_a[0] = -((32 << 18) / 2) - 1;
  d[12].pitch16 = 64;
  d[12].x_first16 = 0;
  d[12].columns = 255;
  d[12].fnum16 = 8;
  for (int a = 0; a < base.angles; a++) {
    pwb_tx_fields_t fields;
    pwb_chan_tx_fields(a ? 40.0 : -40.0, 64, 2, 0, &fields);
    d[12].origin[a] = fields.origin;
    d[12].row_a[a] = fields.row;
    d[12].col_a[a] = fields.column;
  }

  printf("entry rules: one legal job and one job failing each rule\n");
  int wrong = 0;
  for (int code = 0; code <= 12; code++) {
    pwb_plan_t plan;
    int got = pwb_entry_check(&d[code], &plan);
    if (got != code) {
      printf("  FAIL case %d returned code %d\n", code, got);
      wrong++;
    }
    pwb_plan_free(&plan);
  }

  /* The job that no half holds fits once Ns is 512 */
  pwb_desc_t short_lines = d[12];
  short_lines.samples = 512;
  pwb_plan_t plan;
  int fitted = pwb_entry_check(&short_lines, &plan);
  if (fitted != PWB_CODE_DONE) {
    printf("  FAIL the ROW_FIT case with Ns 512 returned code %d\n", fitted);
    wrong++;
  }
  pwb_plan_free(&plan);

  /* Every rule broken at once reports the lowest */
  pwb_desc_t all = d[12];
  all.angles = 0;
  all.samples = 10;
  int got = pwb_entry_check(&all, NULL);
  if (got != PWB_CODE_ANGLES) {
    printf("  FAIL several broken rules returned code %d\n", got);
    wrong++;
  }
  printf("  %s\n", wrong ? "FAIL" : "PASS");
  failures += wrong;
}

/* One angle at 45 degrees over the widest aperture, the review's B8 geometry */
static pwb_desc_t clipped_job(int samples, int t0, int rows) {
  pwb_desc_t d;
  pwb_tx_fields_t fields;
  memset(&d, 0, sizeof(d));
  d.angles = 1;
  d.q = 1;
  d.ch_base = CH_BASE;
  d.ch_line_stride = 2u * (uint32_t)samples;
  d.ch_angle_stride = 128u * d.ch_line_stride;
  d.samples = samples;
  d.t0 = t0;
  d.pitch16 = 64;
  d.columns = 128;
  d.rows = rows;
  d.fnum16 = 8;
  d.amin = 64;
  d.out_base = OUT_BASE;
  d.out_stride = 2u * (uint32_t)rows;
  hann_apodization(d.apod);
  pwb_chan_tx_fields(45.0, 64, 1, 0, &fields);
  d.origin[0] = fields.origin;
  d.row_a[0] = fields.row;
  d.col_a[0] = fields.column;
  return d;
}

/* The fit test counts recorded samples only, at both ends of the half */
static void clipped_fit_cases(void) {
  typedef struct {
    const char *name;
    pwb_desc_t desc;
    int code;
    int64_t klo;
    int64_t k_end;
  } clipped_case_t;
  const clipped_case_t cases[] = {
      {"B8, Ns 512 cuts khi 616 to 511", clipped_job(512, 0, 16), 0, 0, 511},
      {"B8 with Ns 513, one sample over", clipped_job(513, 0, 16), 12, 0, 0},
      {"klo -112 starts the half at 0, khi 511", clipped_job(2048, 7013, 16), 0, -112, 511},
      {"klo -112 with khi 512, one sample over", clipped_job(2048, 7012, 16), 12, 0, 0},
  };

  printf("clipped fit: jobs at the edge of one half, counting recorded samples only\n");
  int wrong = 0;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    pwb_plan_t plan;
    const clipped_case_t *c = &cases[i];
    int got = pwb_entry_check(&c->desc, &plan);
    printf("  %s: code %d", c->name, got);
    if (got == PWB_CODE_DONE) {
      const pwb_band_t *band = &plan.band[0];
      printf(", %d bands, first band %d rows, klo %lld, half from %lld, fill %lld to %lld", plan.count,
             band->rows, (long long)band->klo[0], (long long)band->klo_c[0],
             (long long)band->k_start[0], (long long)band->k_end[0]);
    }
    printf("\n");
    int64_t first = c->klo > 0 ? c->klo : 0;
    if (got != c->code) {
      printf("  FAIL expected code %d\n", c->code);
      wrong++;
    } else if (got == PWB_CODE_DONE &&
               (plan.count != 1 || plan.band[0].klo[0] != c->klo ||
                plan.band[0].klo_c[0] != first || plan.band[0].k_start[0] != first ||
                plan.band[0].k_end[0] != c->k_end)) {
      printf("  FAIL expected one band with klo %lld and a half and fill from %lld to %lld\n",
             (long long)c->klo, (long long)first, (long long)c->k_end);
      wrong++;
    }
    pwb_plan_free(&plan);
  }
  printf("  %s\n", wrong ? "FAIL" : "PASS");
  failures += wrong;
}

static job_t reference_job(const char *name, int angles, double period) {
  static const double reference[5] = {-8.0, -4.0, 0.0, 4.0, 8.0};
  job_t job;
  memset(&job, 0, sizeof(job));
  job.name = name;
  job.angles = angles;
  if (angles == 1) {
    job.theta[0] = 0.0;
  } else {
    memcpy(job.theta, reference, sizeof(reference));
  }
  job.period = period;
  job.pitch16 = 32;
  job.q = 1;
  job.x_first16 = 0;
  job.columns = 128;
  job.first_row = 80;
  job.rows = 1600;
  job.samples = 2048;
  job.t0 = 0;
  job.fnum16 = 32;
  job.amin = 4;
  job.speckle = 20000;
  return job;
}

int main(int argc, char **argv) {
  const char *dump = NULL;
  for (int i = 1; i < argc; i++) {
    if (strcmp(argv[i], "--dump") == 0 && i + 1 < argc) {
      dump = argv[++i];
    } else {
      fprintf(stderr, "usage: %s [--dump FOLDER]\n", argv[0]);
      return 2;
    }
  }

  entry_cases();
  clipped_fit_cases();

  /* Speckle accuracy */
  job_t job = reference_job("1angle_p4", 1, 4.0);
  accuracy_case(&job);
  job = reference_job("1angle_p8", 1, 8.0);
  accuracy_case(&job);
  job = reference_job("5angle_p4", 5, 4.0);
  accuracy_case(&job);
  job = reference_job("5angle_p8", 5, 8.0);
  accuracy_case(&job);

  /* Point targets on the column grid */
  static const pwb_target_t grid[] = {
      {60.0, 150.0, 1.0}, {128.0, 150.0, 1.0}, {196.0, 150.0, 1.0},
      {60.0, 350.0, 1.0}, {128.0, 350.0, 1.0}, {196.0, 350.0, 1.0},
      {60.0, 550.0, 1.0}, {128.0, 550.0, 1.0}, {196.0, 550.0, 1.0},
      {60.0, 750.0, 1.0}, {128.0, 750.0, 1.0}, {196.0, 750.0, 1.0},
  };
  job = reference_job("unsteered", 1, 4.0);
  job.speckle = 0;
  job.targets = grid;
  job.target_count = (int)(sizeof(grid) / sizeof(grid[0]));
  point_case(&job);
  job.name = "steered";
  job.theta[0] = 8.0;
  point_case(&job);

  /* Small job for the independent check */
  if (dump != NULL) {
    static const pwb_target_t few[] = {{40.0, 60.0, 1.0}, {56.0, 90.0, -0.7}};
    job = reference_job("crosscheck", CROSSCHECK_ANGLES, 4.0);
    job.theta[0] = -6.0;
    job.theta[1] = 10.0;
    job.q = 2;
    job.x_first16 = 20 * 32;
    job.columns = 40;
    job.first_row = 60;
    job.rows = 600;
    job.samples = 640;
    job.t0 = 64 * 40 + 13;
    job.fnum16 = 24;
    job.amin = 3;
    job.speckle = 300;
    job.targets = few;
    job.target_count = 2;
    dump_case(&job, dump);

    /* A half that starts at sample 0 above a negative klo, and fills cut at Ns - 1 */
    char folder[1024];
    snprintf(folder, sizeof(folder), "%s/clipped", dump);
    if (mkdir(folder, 0777) != 0 && errno != EEXIST) {
      printf("  cannot make %s\n", folder);
      failures++;
    } else {
      job = reference_job("clipped", 1, 4.0);
      job.theta[0] = 45.0;
      job.pitch16 = 64;
      job.columns = 96;
      job.first_row = 0;
      job.rows = 400;
      job.samples = 600;
      job.t0 = 4000;
      job.fnum16 = 8;
      job.amin = 64;
      job.speckle = 300;
      dump_case(&job, folder);
    }
  }

  printf("pwb_model_check: %d targets met, %d missed, %d internal failures\n", targets_met,
         targets_missed, failures);
  return failures ? 1 : 0;
}
