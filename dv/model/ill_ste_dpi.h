/* DPI-C entry points */
#ifndef ILL_STE_DPI_H
#define ILL_STE_DPI_H

/*
 * SystemVerilog imports:
 *
 *   import "DPI-C" function void ste_mem_clear();
 *   import "DPI-C" function void ste_mem_read_beat(input longint unsigned addr,
 *                                                  output bit [127:0] data);
 *   import "DPI-C" function void ste_mem_write_beat(input longint unsigned addr,
 *                                                   input bit [127:0] data,
 *                                                   input bit [15:0] strb);
 *   import "DPI-C" function longint unsigned ste_mem_read64(input longint unsigned addr);
 *   import "DPI-C" function void ste_mem_write64(input longint unsigned addr,
 *                                                input longint unsigned v);
 *   import "DPI-C" function int ste_speckle_make(input int seed, input int bmode,
 *                                                input longint unsigned base_a,
 *                                                input longint unsigned base_b,
 *                                                input int stride, input int samples,
 *                                                input int lines, input int tz_q8,
 *                                                input int tx_q8, input int strain_ppm,
 *                                                input int snr_db);
 *   import "DPI-C" function int ste_mem_fill_pattern(input int kind, input int seed,
 *                                                    input int bmode,
 *                                                    input longint unsigned base,
 *                                                    input int stride, input int samples,
 *                                                    input int lines, input int value,
 *                                                    input int first, input int count);
 *   import "DPI-C" function void ste_mem_copy_frame(input longint unsigned source,
 *                                                   input longint unsigned destination,
 *                                                   input int stride, input int line_bytes,
 *                                                   input int lines);
 *   import "DPI-C" function int ste_model_entry(input int unsigned regs[64], input int bmode,
 *                                               input int queue_count);
 *   import "DPI-C" function int ste_model_run(input int unsigned regs[64], input int bmode);
 *   import "DPI-C" function longint unsigned ste_model_record(input int k);
 *   import "DPI-C" function void ste_model_kernel_info(input int k, input int level,
 *                                                      output int info[16]);
 *   import "DPI-C" function real ste_model_double_disp_a(input int k);
 *   import "DPI-C" function real ste_model_double_disp_l(input int k);
 *   import "DPI-C" function real ste_model_double_ncc(input int k);
 *   import "DPI-C" function longint ste_model_level_beats(input int level);
 *   import "DPI-C" function int ste_model_errors();
 *
 * regs holds the job registers 0x100 to 0x1FC at index (offset - 0x100) / 4.
 * ste_model_run returns the record count, or minus the entry code. Pattern
 * kinds: 0 constant, 1 random, 2 zero samples first to first + count - 1 of
 * every line, 3 zero lines first to first + count - 1. kernel_info fields are
 * listed as STE_INFO_* in ill_ste_model.h (level 0 is the coarsest).
 */

#include <stdint.h>

#include "svdpi.h"

#include "ill_ste_mem.h"
#include "ill_ste_model.h"
#include "ill_ste_speckle.h"

#ifdef __cplusplus
extern "C" {
#endif

void ste_mem_read_beat(uint64_t addr, svBitVecVal *data);
void ste_mem_write_beat(uint64_t addr, const svBitVecVal *data, const svBitVecVal *strb);

#ifdef __cplusplus
}
#endif

#endif
