/* Speckle-tracking reference model */
#ifndef ILL_STE_MODEL_H
#define ILL_STE_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define STE_REG_WORDS 64
#define STE_MAX_LEVELS 3
#define STE_QUEUE_DEPTH 8

/* Job register word index, (offset - 0x100) / 4 */
enum {
  STE_REG_FRAME_A_LO = 0,
  STE_REG_FRAME_A_HI = 1,
  STE_REG_FRAME_B_LO = 2,
  STE_REG_FRAME_B_HI = 3,
  STE_REG_STRIDE = 4,
  STE_REG_FRAME_SIZE = 5,
  STE_REG_GRID_FIRST = 6,
  STE_REG_GRID_STEP = 7,
  STE_REG_GRID_COUNT = 8,
  STE_REG_JOB_MODE = 9,
  STE_REG_STRAIN = 10,
  STE_REG_BMODE_MEAN = 11,
  STE_REG_RESULT_LO = 12,
  STE_REG_RESULT_HI = 13,
  STE_REG_TAG = 14,
  STE_REG_LEVEL_KERNEL0 = 16, /* level n at 16 + 4 n */
  STE_REG_LEVEL_SEARCH0 = 17  /* level n at 17 + 4 n */
};

/* Entry codes */
enum {
  STE_ENTRY_OK = 0,
  STE_ENTRY_QUEUE_FULL = 1,
  STE_ENTRY_FORMAT = 2,
  STE_ENTRY_FRAME_SIZE = 3,
  STE_ENTRY_ALIGN = 4,
  STE_ENTRY_STRIDE = 5,
  STE_ENTRY_ADDRESS = 6,
  STE_ENTRY_GRID_COUNT = 7,
  STE_ENTRY_GRID_RANGE = 8,
  STE_ENTRY_LEVEL_COUNT = 9,
  STE_ENTRY_KERNEL = 10,
  STE_ENTRY_SEARCH = 11,
  STE_ENTRY_STRAIN = 12,
  STE_ENTRY_MEAN_WINDOW = 13
};

/* Fields of ste_model_kernel_info */
enum {
  STE_INFO_A_LO = 0,
  STE_INFO_A_HI = 1,
  STE_INFO_L_LO = 2,
  STE_INFO_L_HI = 3,
  STE_INFO_EMPTY = 4,
  STE_INFO_PEAK_A = 5,   /* lag a*, 0 when no peak was searched */
  STE_INFO_PEAK_L = 6,
  STE_INFO_CENTRE_A = 7,
  STE_INFO_CENTRE_L = 8,
  STE_INFO_ZERO = 9,
  STE_INFO_EDGE = 10,
  STE_INFO_NCC = 11,
  STE_INFO_EXACT = 12,   /* 1 when an independent check found the peak to be the exact maximum */
  STE_INFO_U = 13,       /* level displacement, 1/256 level sample */
  STE_INFO_V = 14,       /* level displacement, 1/256 line */
  STE_INFO_SEARCHED = 15, /* 1 when a peak was searched (non-empty, Ek > 0) */
  STE_INFO_WORDS = 16
};

typedef struct {
  int ka;
  int kl;
  int dlog;
  int sa;
  int sl;
} ste_level_t;

/* Job fields, masked to their register widths */
typedef struct {
  uint64_t frame_a;
  uint64_t frame_b;
  uint64_t result;
  uint32_t stride;
  int samples;
  int lines;
  int z0;
  int x0;
  int dz;
  int dx;
  int nz;
  int nx;
  int levels;
  int bmode;
  int window;
  int threshold; /* signed Q1.15 */
  int mean_window; /* bmode mean window M, samples */
  int tag;
  ste_level_t level[STE_MAX_LEVELS];
} ste_job_t;

/* Double-precision path of one kernel at one level */
typedef struct {
  int ca;
  int cl;
  int a_lo;
  int a_hi;
  int l_lo;
  int l_hi;
  int empty;
  int zero;
  int edge;
  int peak_a;
  int peak_l;
  double ncc;
  double offset_a; /* level samples */
  double offset_l; /* lines */
  double u;        /* level samples */
  double v;        /* lines */
} ste_kernel_double_t;

/* Fixed-point result of one kernel at one level */
typedef struct {
  int cz;
  int cx;
  int za0c;
  int za1c;
  int xl0c;
  int xl1c;
  int ca;
  int cl;
  int a_lo;
  int a_hi;
  int l_lo;
  int l_hi;
  int empty;
  int zero;
  int edge;
  int searched;
  int peak_a;
  int peak_l;
  int exact;
  int ncc;
  int ncc_a_minus; /* neighbours, valid when the axis was fitted */
  int ncc_a_plus;
  int ncc_l_minus;
  int ncc_l_plus;
  int fit_a;
  int fit_l;
  int offset_a; /* 1/256 level sample */
  int offset_l; /* 1/256 line */
  int u;
  int v;
  int64_t ek;
  int64_t c_peak;
  int64_t e_peak;
  ste_kernel_double_t dbl;
} ste_kernel_t;

/* Job registers */
void ste_job_decode(const unsigned int *regs, ste_job_t *job);
void ste_job_encode(const ste_job_t *job, unsigned int *regs);
int ste_job_entry(const ste_job_t *job, int bmode, int queue_count);
int ste_model_entry(const unsigned int *regs, int bmode, int queue_count);

/*
 * Runs a job on the current memory. Returns the number of records, or
 * minus the entry code when the job would be rejected (queue empty).
 */
int ste_model_run(const unsigned int *regs, int bmode);
int ste_model_run_job(const ste_job_t *job);

/* Results of the last run, index k = ix * nz + iz */
int ste_model_kernels(void);
uint64_t ste_model_record(int k);
const ste_kernel_t *ste_model_kernel(int k, int level);
void ste_model_kernel_info(int k, int level, int *info);
double ste_model_double_disp_a(int k); /* full-rate samples */
double ste_model_double_disp_l(int k); /* lines */
double ste_model_double_ncc(int k);

/*
 * Array beats of one level of the last run: for every kernel, its groups
 * (lateral lags times blocks of 16 axial lags, one group when empty) times
 * Kl' ceil(Ka' / 16). A busy cycle is one such beat.
 */
int64_t ste_model_level_beats(int level);

/* Internal inconsistencies found since start (peak or rsqrt self-checks) */
int ste_model_errors(void);

/*
 * Double NCC over the legal window of the double path of kernel k at a
 * level, l-major then a, (a_hi - a_lo + 1) (l_hi - l_lo + 1) values.
 * Returns the count, 0 for an empty or zero kernel, or -1 when it does
 * not fit in capacity.
 */
int ste_model_double_ncc_map(int k, int level, double *map, int capacity);

/* Level line of frame 0 (A) or 1 (B) of the last run, NULL if absent */
const int16_t *ste_model_level_line(int frame, int level, int line, int *length);

/* Arithmetic shared with the unit testbenches */
int ste_ncc(int64_t c, int64_t ek, int64_t e);
uint32_t ste_rsqrt_table(int index);
int ste_fit_offset(int n_minus, int n0, int n_plus);
int ste_score_compare(int64_t cx, int64_t ex, int64_t cy, int64_t ey); /* -1, 0 or 1 */

/* Limb-based score compare, kept apart from the one above for self-checks */
int ste_score_compare_reference(int64_t cx, int64_t ex, int64_t cy, int64_t ey);

/* Record fields */
static inline int ste_record_disp_a(uint64_t r) { return (int)((int64_t)r >> 44); }
static inline int ste_record_disp_l(uint64_t r) { return (int)((int64_t)(r << 20) >> 50); }
static inline int ste_record_ncc(uint64_t r) { return (int)((int64_t)(r << 34) >> 48); }
static inline int ste_record_strain(uint64_t r) { return (int)((int64_t)(r << 50) >> 53); }
static inline int ste_record_zero(uint64_t r) { return (int)((r >> 2) & 1); }
static inline int ste_record_edge(uint64_t r) { return (int)((r >> 1) & 1); }
static inline int ste_record_masked(uint64_t r) { return (int)(r & 1); }

#ifdef __cplusplus
}
#endif

#endif
