/* Beamformer testbench DPI-C entry points */
#ifndef ILL_PWB_DPI_H
#define ILL_PWB_DPI_H

#include <stdint.h>

#include "svdpi.h"

/*
 * The testbench imports these in dv/pwb/tb/ill_pwb_tb_pkg.sv. A simulator that
 * compiles this model as C++ links them only with C linkage.
 */

#ifdef __cplusplus
extern "C" {
#endif

/* Memory behind the master */
void pwb_tb_mem_clear(void);
void pwb_tb_mem_read_beat(uint64_t addr, svBitVecVal *data);
void pwb_tb_mem_write_beat(uint64_t addr, const svBitVecVal *data, const svBitVecVal *strb);
unsigned int pwb_tb_mem_read32(uint64_t addr);
void pwb_tb_mem_write32(uint64_t addr, unsigned int value);
void pwb_tb_mem_fill_random(uint64_t addr, uint64_t bytes, int seed);
void pwb_tb_mem_snapshot(void);

/* Channel data generator */
void pwb_tb_chan_begin(int seed, int pitch16, int samples, int t0);
void pwb_tb_chan_angle(double theta);
void pwb_tb_chan_shape(double period, double peak_fraction, double snr_db);
void pwb_tb_chan_target(double x, double z, double amplitude);
void pwb_tb_chan_speckle(int count, double x0, double x1, double z0, double z1);
void pwb_tb_chan_plane(double z, double amplitude);
int pwb_tb_chan_write(uint64_t base, unsigned int line_stride, unsigned int angle_stride);
void pwb_tb_tx_fields(double theta, int pitch16, int q, int x_first16, int *origin, int *row_a,
                      int *col_a);

/* Reference model and checks */
int pwb_tb_job_add(uint64_t desc_addr);
int pwb_tb_job_code(int job);
unsigned int pwb_tb_job_tag(int job);
int pwb_tb_job_saturated(int job);
int pwb_tb_job_bands(int job);
int pwb_tb_job_band_rows(int job, int band);
int pwb_tb_job_band_row0(int job, int band);
int64_t pwb_tb_job_band_klo(int job, int band, int angle);
int pwb_tb_job_passes(int job);
int pwb_tb_job_pixel(int job, int column, int row);
void pwb_tb_job_abort(int job);
void pwb_tb_job_clear(void);
int pwb_tb_read_check(uint64_t addr, int beats);
int pwb_tb_check_memory(int limit);

#ifdef __cplusplus
}
#endif

#endif
