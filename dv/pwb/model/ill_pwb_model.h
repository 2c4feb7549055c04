/* Beamformer transaction-level model */
#ifndef ILL_PWB_MODEL_H
#define ILL_PWB_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PWB_DESC_BYTES 384
#define PWB_CHANNELS 128
#define PWB_ANGLES_MAX 16
#define PWB_APOD_ENTRIES 32
#define PWB_HALF_SAMPLES 512
#define PWB_ACC_DEPTH 8192
#define PWB_ACC_ROWS 4

/* Completion codes */
enum {
  PWB_CODE_DONE = 0,
  PWB_CODE_ANGLES = 1,
  PWB_CODE_SAMPLES = 2,
  PWB_CODE_ALIGN = 3,
  PWB_CODE_PITCH = 4,
  PWB_CODE_COLUMNS = 5,
  PWB_CODE_ROWS = 6,
  PWB_CODE_APERTURE = 7,
  PWB_CODE_OUT_STRIDE = 8,
  PWB_CODE_ADDRESS = 9,
  PWB_CODE_ROW_A = 10,
  PWB_CODE_COL_A = 11,
  PWB_CODE_ROW_FIT = 12,
  PWB_CODE_ABORTED = 15
};

/* Reads count bytes at addr, unwritten bytes as zero */
typedef void (*pwb_read_t)(void *context, uint64_t addr, uint8_t *data, size_t count);

typedef struct {
  pwb_read_t read;
  void *context;
} pwb_memory_t;

/* Flat buffer at a base address, for pwb_memory_t.context */
typedef struct {
  uint64_t base;
  const uint8_t *data;
  size_t size;
} pwb_flat_t;

void pwb_flat_read(void *context, uint64_t addr, uint8_t *data, size_t count);

/* Descriptor fields, masked to their widths */
typedef struct {
  uint32_t tag;
  int angles;
  int q;
  int shift;
  uint64_t ch_base;
  uint32_t ch_line_stride;
  uint32_t ch_angle_stride;
  int samples;
  int t0;
  int pitch16;
  int x_first16;
  int columns;
  int first_row;
  int rows;
  int fnum16;
  int amin;
  uint64_t out_base;
  uint32_t out_stride;
  uint8_t apod[PWB_APOD_ENTRIES];
  int32_t origin[PWB_ANGLES_MAX];
  int32_t row_a[PWB_ANGLES_MAX];
  int32_t col_a[PWB_ANGLES_MAX];
} pwb_desc_t;

void pwb_desc_decode(const uint8_t image[PWB_DESC_BYTES], pwb_desc_t *desc);

/* Reserved bits and words are written as zero */
void pwb_desc_encode(const pwb_desc_t *desc, uint8_t image[PWB_DESC_BYTES]);

/* One band: its rows, and per angle the planner's klo, the half's first sample and the fill */
typedef struct {
  int row0;
  int rows;
  int64_t klo[PWB_ANGLES_MAX];
  int64_t klo_c[PWB_ANGLES_MAX]; /* max(klo, 0) */
  int64_t k_start[PWB_ANGLES_MAX];
  int64_t k_end[PWB_ANGLES_MAX]; /* below k_start for an empty fill */
} pwb_band_t;

typedef struct {
  int passes;
  int count;
  pwb_band_t *band;
} pwb_plan_t;

/*
 * Applies the entry rules in order and returns the first failing code,
 * or 0. For a legal job the band plan is filled in when plan is not NULL.
 */
int pwb_entry_check(const pwb_desc_t *desc, pwb_plan_t *plan);
void pwb_plan_free(pwb_plan_t *plan);

typedef struct {
  int code;
  uint32_t tag;
  long saturated;
  pwb_desc_t desc;
  pwb_plan_t plan;
  /* Column c, row first_row + r at index c * rows + r */
  int16_t *out;
  int32_t *acc;
  double *exact; /* double path accumulator when asked for */
  /* In-aperture taps that need a word of recorded samples outside their band's half, never expected */
  long outside_half;
} pwb_result_t;

/*
 * Runs one job. Returns the completion code (0 to 12), or -1 when memory
 * runs out. The result is filled in for every code and freed with
 * pwb_result_free.
 */
int pwb_model_run(const uint8_t image[PWB_DESC_BYTES], const pwb_memory_t *memory,
                  int exact, pwb_result_t *result);
void pwb_result_free(pwb_result_t *result);

/* Expected output byte at addr, or -1 when no pixel covers it */
int pwb_result_byte(const pwb_result_t *result, uint64_t addr);

/* Fixed-point terms of the specification */
int64_t pwb_tx(const pwb_desc_t *desc, int angle, int row, int column);
int64_t pwb_txr(const pwb_desc_t *desc, int angle, int row, int column);
int64_t pwb_rx(int row, int64_t d16);
int64_t pwb_rx64(int row, int64_t d16);
int64_t pwb_x16(const pwb_desc_t *desc, int column);
int64_t pwb_aperture16(const pwb_desc_t *desc, int row);
int pwb_weight(const pwb_desc_t *desc, int row, int64_t d16);
int pwb_angle_bits(int angles);

#ifdef __cplusplus
}
#endif

#endif
