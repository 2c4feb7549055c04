// Hierarchy sequencer

`include "ill_ste_defs.vh"

module ill_ste_seq #(
    parameter BMODE = 0,
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,

    // Jobs
    input wire s_job_valid,
    output wire s_job_ready,
    input wire [`ILL_JOB_W-1:0] s_job_data,
    output wire job_done,
    output wire [1:0] job_done_outcome,
    output wire [1:0] job_done_err_resp,
    output wire job_done_err_write,
    output wire [`ILL_ADDR_W-1:0] job_done_err_addr,
    output wire [31:0] job_cycles,
    output wire [31:0] busy_cycles,
    output wire [31:0] level0_cycles,
    output wire [31:0] level1_cycles,
    output wire [31:0] level2_cycles,
    output wire job_flush,

    // Fetch
    output wire m_rd_desc_valid,
    input wire m_rd_desc_ready,
    output wire [`ILL_RDD_W-1:0] m_rd_desc_data,
    output wire m_fill_desc_valid,
    input wire m_fill_desc_ready,
    output wire [`ILL_FILL_W-1:0] m_fill_desc_data,
    input wire fill_done,
    input wire fill_done_search,
    input wire fill_done_half,

    // Correlation array
    output wire m_kdesc_valid,
    input wire m_kdesc_ready,
    output wire [`ILL_KD_W-1:0] m_kdesc_data,
    input wire tile_release,
    input wire tile_release_half,
    input wire array_busy,

    // Results
    input wire s_result_valid,
    output wire s_result_ready,
    input wire [`ILL_KR_W-1:0] s_result_data,
    output wire m_result_valid,
    input wire m_result_ready,
    output wire [`ILL_KR_W-1:0] m_result_data,
    output wire [`ILL_SC_W-1:0] strain_cfg,

    // Write-back
    output wire m_wr_desc_valid,
    input wire m_wr_desc_ready,
    output wire [`ILL_WRD_W-1:0] m_wr_desc_data,
    input wire dma_error,
    input wire [`ILL_ERR_W-1:0] dma_error_data,
    input wire dma_quiet,
    input wire wr_done
);

  localparam COUNT_W = $clog2(`ILL_TILE_MAX_KERNELS + 1);
  localparam FIELD_ADDR_W = $clog2(`ILL_FIELD_DEPTH);

  // Tiles do not depend on the array width.
  /* verilator lint_off UNUSEDPARAM */
  localparam ARRAY_LANES = LANES;
  /* verilator lint_on UNUSEDPARAM */

  // Job and level parameters
  wire issue_enable;
  wire [`ILL_ADDR_W-1:0] frame_a;
  wire [`ILL_ADDR_W-1:0] frame_b;
  wire [`ILL_STRIDE_W-1:0] stride;
  wire [`ILL_SAMPLES_W-1:0] frame_samples;
  wire [`ILL_LINES_W-1:0] frame_last_line;
  wire [`ILL_SAMPLES_W-1:0] grid_z;
  wire [`ILL_LINES_W-1:0] grid_x;
  wire [`ILL_GRID_STEP_Z_W-1:0] step_z;
  wire [`ILL_GRID_STEP_X_W-1:0] step_x;
  wire [`ILL_GRID_N_W-1:0] count_z;
  wire [`ILL_GRID_N_W-1:0] count_x;
  wire [`ILL_MEAN_W-1:0] mean_window;
  wire level_start;
  wire first_level;
  wire read_select;
  wire [`ILL_DLOG_W-1:0] level_dlog;
  wire [`ILL_DLOG_W-1:0] previous_dlog;
  wire [`ILL_KA_W-1:0] level_ka;
  wire [`ILL_KL_W-1:0] level_kl;
  wire [`ILL_SA_W-1:0] level_sa;
  wire [`ILL_SL_W-1:0] level_sl;
  wire [`ILL_SAMPLES_W-1:0] level_last_sample;

  wire field_wr_valid;
  wire field_wr_select;
  wire [FIELD_ADDR_W-1:0] field_wr_addr;
  wire [`ILL_FIELD_W-1:0] field_wr_data;

  // Run jobs and levels
  ill_ste_seq_job u_job (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_data(s_job_data),
      .job_done(job_done),
      .job_done_outcome(job_done_outcome),
      .job_done_err_resp(job_done_err_resp),
      .job_done_err_write(job_done_err_write),
      .job_done_err_addr(job_done_err_addr),
      .job_cycles(job_cycles),
      .busy_cycles(busy_cycles),
      .level0_cycles(level0_cycles),
      .level1_cycles(level1_cycles),
      .level2_cycles(level2_cycles),
      .job_flush(job_flush),
      .array_busy(array_busy),
      .m_wr_desc_valid(m_wr_desc_valid),
      .m_wr_desc_ready(m_wr_desc_ready),
      .m_wr_desc_data(m_wr_desc_data),
      .dma_error(dma_error),
      .dma_error_data(dma_error_data),
      .dma_quiet(dma_quiet),
      .wr_done(wr_done),
      .strain_cfg(strain_cfg),
      .s_result_valid(s_result_valid),
      .s_result_ready(s_result_ready),
      .s_result_data(s_result_data),
      .m_result_valid(m_result_valid),
      .m_result_ready(m_result_ready),
      .m_result_data(m_result_data),
      .field_wr_valid(field_wr_valid),
      .field_wr_select(field_wr_select),
      .field_wr_addr(field_wr_addr),
      .field_wr_data(field_wr_data),
      .issue_enable(issue_enable),
      .frame_a(frame_a),
      .frame_b(frame_b),
      .stride(stride),
      .frame_samples(frame_samples),
      .frame_last_line(frame_last_line),
      .grid_z(grid_z),
      .grid_x(grid_x),
      .step_z(step_z),
      .step_x(step_x),
      .count_z(count_z),
      .count_x(count_x),
      .mean_window(mean_window),
      .level_start(level_start),
      .first_level(first_level),
      .read_select(read_select),
      .level_dlog(level_dlog),
      .previous_dlog(previous_dlog),
      .level_ka(level_ka),
      .level_kl(level_kl),
      .level_sa(level_sa),
      .level_sl(level_sl),
      .level_last_sample(level_last_sample)
  );

  // Walk kernels and find their centres
  wire centre_valid;
  wire centre_ready;
  wire [`ILL_KERNEL_IDX_W-1:0] centre_index;
  wire [`ILL_SAMPLES_W-1:0] centre_z;
  wire [`ILL_LINES_W-1:0] centre_x;
  wire [`ILL_CENTRE_A_W-1:0] centre_a;
  wire [`ILL_CENTRE_L_W-1:0] centre_l;
  wire centre_column_last;

  ill_ste_seq_field #(
      .BMODE(BMODE)
  ) u_field (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .level_start(level_start),
      .first_level(first_level),
      .read_select(read_select),
      .level_dlog(level_dlog),
      .previous_dlog(previous_dlog),
      .grid_z(grid_z),
      .grid_x(grid_x),
      .step_z(step_z),
      .step_x(step_x),
      .count_z(count_z),
      .count_x(count_x),
      .field_wr_valid(field_wr_valid),
      .field_wr_select(field_wr_select),
      .field_wr_addr(field_wr_addr),
      .field_wr_data(field_wr_data),
      .m_centre_valid(centre_valid),
      .m_centre_ready(centre_ready),
      .m_centre_index(centre_index),
      .m_centre_z(centre_z),
      .m_centre_x(centre_x),
      .m_centre_a(centre_a),
      .m_centre_l(centre_l),
      .m_centre_column_last(centre_column_last)
  );

  // Compute kernel geometry
  wire kernel_valid;
  wire kernel_ready;
  wire [`ILL_KERNEL_IDX_W-1:0] kernel_index;
  wire [`ILL_SAMPLES_W-1:0] kernel_ref_z0;
  wire [`ILL_SAMPLES_W-1:0] kernel_ref_z1;
  wire [`ILL_LINES_W-1:0] kernel_ref_x0;
  wire [`ILL_LINES_W-1:0] kernel_ref_x1;
  wire [`ILL_KA_W-1:0] kernel_ka;
  wire [`ILL_KL_W-1:0] kernel_kl;
  wire [`ILL_SAMPLES_W-1:0] kernel_search_z0;
  wire [`ILL_SAMPLES_W-1:0] kernel_search_z1;
  wire [`ILL_LINES_W-1:0] kernel_search_x0;
  wire [`ILL_LINES_W-1:0] kernel_search_x1;
  wire [`ILL_LAG_A_W-1:0] kernel_a_lo;
  wire [`ILL_LAG_A_W-1:0] kernel_a_hi;
  wire [`ILL_LAG_L_W-1:0] kernel_l_lo;
  wire [`ILL_LAG_L_W-1:0] kernel_l_hi;
  wire [`ILL_CENTRE_A_W-1:0] kernel_centre_a;
  wire [`ILL_CENTRE_L_W-1:0] kernel_centre_l;
  wire kernel_empty;
  wire kernel_column_last;

  ill_ste_seq_geom u_geom (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .level_dlog(level_dlog),
      .level_ka(level_ka),
      .level_kl(level_kl),
      .level_sa(level_sa),
      .level_sl(level_sl),
      .level_last_sample(level_last_sample),
      .frame_last_line(frame_last_line),
      .s_centre_valid(centre_valid),
      .s_centre_ready(centre_ready),
      .s_centre_index(centre_index),
      .s_centre_z(centre_z),
      .s_centre_x(centre_x),
      .s_centre_a(centre_a),
      .s_centre_l(centre_l),
      .s_centre_column_last(centre_column_last),
      .m_kernel_valid(kernel_valid),
      .m_kernel_ready(kernel_ready),
      .m_kernel_index(kernel_index),
      .m_kernel_ref_z0(kernel_ref_z0),
      .m_kernel_ref_z1(kernel_ref_z1),
      .m_kernel_ref_x0(kernel_ref_x0),
      .m_kernel_ref_x1(kernel_ref_x1),
      .m_kernel_ka(kernel_ka),
      .m_kernel_kl(kernel_kl),
      .m_kernel_search_z0(kernel_search_z0),
      .m_kernel_search_z1(kernel_search_z1),
      .m_kernel_search_x0(kernel_search_x0),
      .m_kernel_search_x1(kernel_search_x1),
      .m_kernel_a_lo(kernel_a_lo),
      .m_kernel_a_hi(kernel_a_hi),
      .m_kernel_l_lo(kernel_l_lo),
      .m_kernel_l_hi(kernel_l_hi),
      .m_kernel_centre_a(kernel_centre_a),
      .m_kernel_centre_l(kernel_centre_l),
      .m_kernel_empty(kernel_empty),
      .m_kernel_column_last(kernel_column_last)
  );

  // Plan tiles
  wire stash_valid;
  wire stash_ready;
  wire [`ILL_KERNEL_IDX_W-1:0] stash_index;
  wire [`ILL_SAMPLES_W-1:0] stash_ref_z;
  wire [`ILL_LINES_W-1:0] stash_ref_x;
  wire [`ILL_KA_W-1:0] stash_ka;
  wire [`ILL_KL_W-1:0] stash_kl;
  wire [`ILL_SAMPLES_W-1:0] stash_search_z;
  wire [`ILL_LINES_W-1:0] stash_search_x;
  wire [`ILL_LAG_A_W-1:0] stash_a_lo;
  wire [`ILL_LAG_A_W-1:0] stash_a_hi;
  wire [`ILL_LAG_L_W-1:0] stash_l_lo;
  wire [`ILL_LAG_L_W-1:0] stash_l_hi;
  wire [`ILL_CENTRE_A_W-1:0] stash_centre_a;
  wire [`ILL_CENTRE_L_W-1:0] stash_centre_l;
  wire stash_empty;

  wire tile_valid;
  wire tile_ready;
  wire [COUNT_W-1:0] tile_count;
  wire [`ILL_SAMPLES_W-1:0] tile_ref_start;
  wire [`ILL_PITCH_W-1:0] tile_ref_pitch;
  wire [`ILL_LINES_W-1:0] tile_ref_line;
  wire [`ILL_LINES_W-1:0] tile_ref_lines;
  wire [`ILL_SAMPLES_W-1:0] tile_search_start;
  wire [`ILL_PITCH_W-1:0] tile_search_pitch;
  wire [`ILL_LINES_W-1:0] tile_search_line;
  wire [`ILL_LINES_W-1:0] tile_search_lines;

  ill_ste_seq_plan u_plan (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_kernel_valid(kernel_valid),
      .s_kernel_ready(kernel_ready),
      .s_kernel_index(kernel_index),
      .s_kernel_ref_z0(kernel_ref_z0),
      .s_kernel_ref_z1(kernel_ref_z1),
      .s_kernel_ref_x0(kernel_ref_x0),
      .s_kernel_ref_x1(kernel_ref_x1),
      .s_kernel_ka(kernel_ka),
      .s_kernel_kl(kernel_kl),
      .s_kernel_search_z0(kernel_search_z0),
      .s_kernel_search_z1(kernel_search_z1),
      .s_kernel_search_x0(kernel_search_x0),
      .s_kernel_search_x1(kernel_search_x1),
      .s_kernel_a_lo(kernel_a_lo),
      .s_kernel_a_hi(kernel_a_hi),
      .s_kernel_l_lo(kernel_l_lo),
      .s_kernel_l_hi(kernel_l_hi),
      .s_kernel_centre_a(kernel_centre_a),
      .s_kernel_centre_l(kernel_centre_l),
      .s_kernel_empty(kernel_empty),
      .s_kernel_column_last(kernel_column_last),
      .m_stash_valid(stash_valid),
      .m_stash_ready(stash_ready),
      .m_stash_index(stash_index),
      .m_stash_ref_z(stash_ref_z),
      .m_stash_ref_x(stash_ref_x),
      .m_stash_ka(stash_ka),
      .m_stash_kl(stash_kl),
      .m_stash_search_z(stash_search_z),
      .m_stash_search_x(stash_search_x),
      .m_stash_a_lo(stash_a_lo),
      .m_stash_a_hi(stash_a_hi),
      .m_stash_l_lo(stash_l_lo),
      .m_stash_l_hi(stash_l_hi),
      .m_stash_centre_a(stash_centre_a),
      .m_stash_centre_l(stash_centre_l),
      .m_stash_empty(stash_empty),
      .m_tile_valid(tile_valid),
      .m_tile_ready(tile_ready),
      .m_tile_count(tile_count),
      .m_tile_ref_start(tile_ref_start),
      .m_tile_ref_pitch(tile_ref_pitch),
      .m_tile_ref_line(tile_ref_line),
      .m_tile_ref_lines(tile_ref_lines),
      .m_tile_search_start(tile_search_start),
      .m_tile_search_pitch(tile_search_pitch),
      .m_tile_search_line(tile_search_line),
      .m_tile_search_lines(tile_search_lines)
  );

  // Fetch tiles into free halves
  wire issued_valid;
  wire issued_ready;
  wire issued_half;
  wire [COUNT_W-1:0] issued_count;
  wire [`ILL_SAMPLES_W-1:0] issued_ref_start;
  wire [`ILL_PITCH_W-1:0] issued_ref_pitch;
  wire [`ILL_LINES_W-1:0] issued_ref_line;
  wire [`ILL_SAMPLES_W-1:0] issued_search_start;
  wire [`ILL_PITCH_W-1:0] issued_search_pitch;
  wire [`ILL_LINES_W-1:0] issued_search_line;

  ill_ste_seq_fetch #(
      .BMODE(BMODE)
  ) u_fetch (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .issue_enable(issue_enable),
      .frame_a(frame_a),
      .frame_b(frame_b),
      .stride(stride),
      .frame_samples(frame_samples),
      .level_dlog(level_dlog),
      .mean_window(mean_window),
      .s_tile_valid(tile_valid),
      .s_tile_ready(tile_ready),
      .s_tile_count(tile_count),
      .s_tile_ref_start(tile_ref_start),
      .s_tile_ref_pitch(tile_ref_pitch),
      .s_tile_ref_line(tile_ref_line),
      .s_tile_ref_lines(tile_ref_lines),
      .s_tile_search_start(tile_search_start),
      .s_tile_search_pitch(tile_search_pitch),
      .s_tile_search_line(tile_search_line),
      .s_tile_search_lines(tile_search_lines),
      .tile_release(tile_release),
      .tile_release_half(tile_release_half),
      .m_rd_desc_valid(m_rd_desc_valid),
      .m_rd_desc_ready(m_rd_desc_ready),
      .m_rd_desc_data(m_rd_desc_data),
      .m_fill_desc_valid(m_fill_desc_valid),
      .m_fill_desc_ready(m_fill_desc_ready),
      .m_fill_desc_data(m_fill_desc_data),
      .m_issued_valid(issued_valid),
      .m_issued_ready(issued_ready),
      .m_issued_half(issued_half),
      .m_issued_count(issued_count),
      .m_issued_ref_start(issued_ref_start),
      .m_issued_ref_pitch(issued_ref_pitch),
      .m_issued_ref_line(issued_ref_line),
      .m_issued_search_start(issued_search_start),
      .m_issued_search_pitch(issued_search_pitch),
      .m_issued_search_line(issued_search_line)
  );

  // Release kernel descriptors of filled tiles
  ill_ste_seq_kdesc u_kdesc (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .issue_enable(issue_enable),
      .s_stash_valid(stash_valid),
      .s_stash_ready(stash_ready),
      .s_stash_index(stash_index),
      .s_stash_ref_z(stash_ref_z),
      .s_stash_ref_x(stash_ref_x),
      .s_stash_ka(stash_ka),
      .s_stash_kl(stash_kl),
      .s_stash_search_z(stash_search_z),
      .s_stash_search_x(stash_search_x),
      .s_stash_a_lo(stash_a_lo),
      .s_stash_a_hi(stash_a_hi),
      .s_stash_l_lo(stash_l_lo),
      .s_stash_l_hi(stash_l_hi),
      .s_stash_centre_a(stash_centre_a),
      .s_stash_centre_l(stash_centre_l),
      .s_stash_empty(stash_empty),
      .s_issued_valid(issued_valid),
      .s_issued_ready(issued_ready),
      .s_issued_half(issued_half),
      .s_issued_count(issued_count),
      .s_issued_ref_start(issued_ref_start),
      .s_issued_ref_pitch(issued_ref_pitch),
      .s_issued_ref_line(issued_ref_line),
      .s_issued_search_start(issued_search_start),
      .s_issued_search_pitch(issued_search_pitch),
      .s_issued_search_line(issued_search_line),
      .fill_done(fill_done),
      .fill_done_search(fill_done_search),
      .fill_done_half(fill_done_half),
      .m_kdesc_valid(m_kdesc_valid),
      .m_kdesc_ready(m_kdesc_ready),
      .m_kdesc_data(m_kdesc_data)
  );

endmodule
