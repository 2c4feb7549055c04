// Job start progress proof harness

`include "ill_ste_defs.vh"

module ill_ste_progress_formal (
    input logic aclk,
    input logic aresetn,

    // Register block
    input logic push,
    input logic [`ILL_JOB_W-1:0] push_data,
    input logic resume,
    input logic flush,

    // Rest of the engine
    input logic array_busy,
    input logic m_wr_desc_ready,
    input logic dma_error,
    input logic [`ILL_ERR_W-1:0] dma_error_data,
    input logic dma_quiet,
    input logic wr_done,
    input logic s_result_valid,
    input logic [`ILL_KR_W-1:0] s_result_data,
    input logic m_result_ready
);

  localparam int COUNT_W = `ILL_QUEUE_COUNT_W;

  // Jobs start at most this many cycles after the engine goes idle with a job waiting
  localparam int START_BOUND = 1;

  logic m_job_valid;
  logic m_job_ready;
  logic [`ILL_JOB_W-1:0] m_job_data;
  logic job_done;
  logic [1:0] job_done_outcome;
  logic [COUNT_W-1:0] count;
  logic full;
  logic running;
  logic halted;
  logic [`ILL_TAG_W-1:0] running_tag;
  logic drained;

  ill_ste_queue u_queue (
      .aclk(aclk),
      .aresetn(aresetn),
      .push(push),
      .push_data(push_data),
      .resume(resume),
      .flush(flush),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_data(m_job_data),
      .job_done(job_done),
      .job_done_outcome(job_done_outcome),
      .count(count),
      .full(full),
      .running(running),
      .halted(halted),
      .running_tag(running_tag),
      .drained(drained)
  );

  logic [1:0] job_done_err_resp;
  logic job_done_err_write;
  logic [`ILL_ADDR_W-1:0] job_done_err_addr;
  logic [31:0] job_cycles;
  logic [31:0] busy_cycles;
  logic [31:0] level0_cycles;
  logic [31:0] level1_cycles;
  logic [31:0] level2_cycles;
  logic job_flush;
  logic m_wr_desc_valid;
  logic [`ILL_WRD_W-1:0] m_wr_desc_data;
  logic [`ILL_SC_W-1:0] strain_cfg;
  logic s_result_ready;
  logic m_result_valid;
  logic [`ILL_KR_W-1:0] m_result_data;
  logic field_wr_valid;
  logic field_wr_select;
  logic [$clog2(`ILL_FIELD_DEPTH)-1:0] field_wr_addr;
  logic [`ILL_FIELD_W-1:0] field_wr_data;
  logic issue_enable;
  logic [`ILL_ADDR_W-1:0] frame_a;
  logic [`ILL_ADDR_W-1:0] frame_b;
  logic [`ILL_STRIDE_W-1:0] stride;
  logic [`ILL_SAMPLES_W-1:0] frame_samples;
  logic [`ILL_LINES_W-1:0] frame_last_line;
  logic [`ILL_SAMPLES_W-1:0] grid_z;
  logic [`ILL_LINES_W-1:0] grid_x;
  logic [`ILL_GRID_STEP_Z_W-1:0] step_z;
  logic [`ILL_GRID_STEP_X_W-1:0] step_x;
  logic [`ILL_GRID_N_W-1:0] count_z;
  logic [`ILL_GRID_N_W-1:0] count_x;
  logic [`ILL_MEAN_W-1:0] mean_window;
  logic level_start;
  logic first_level;
  logic read_select;
  logic [`ILL_DLOG_W-1:0] level_dlog;
  logic [`ILL_DLOG_W-1:0] previous_dlog;
  logic [`ILL_KA_W-1:0] level_ka;
  logic [`ILL_KL_W-1:0] level_kl;
  logic [`ILL_SA_W-1:0] level_sa;
  logic [`ILL_SL_W-1:0] level_sl;
  logic [`ILL_SAMPLES_W-1:0] level_last_sample;

  ill_ste_seq_job u_job (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_job_valid(m_job_valid),
      .s_job_ready(m_job_ready),
      .s_job_data(m_job_data),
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

  logic start;

  assign start = m_job_valid && m_job_ready;

  // Start in reset. The register block queues only into free space and never in a flush cycle.
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!push || !full);
      assume (!(push && flush));
    end
  end

  // Count the cycles a queued job waits on an idle engine and a queue that is not halted
  logic waiting;
  logic [1:0] idle_wait;

  assign waiting = (count > COUNT_W'(running)) && !halted && m_job_ready;

  always_ff @(posedge aclk) begin
    if (!aresetn || !waiting || start) begin
      idle_wait <= '0;
    end else if (idle_wait != 2'd3) begin
      idle_wait <= idle_wait + 1'b1;
    end
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      start_within_bound : assert (int'(idle_wait) <= START_BOUND);
      start_at_bound : assert (!(waiting && (int'(idle_wait) == START_BOUND)) || start);
      idle_engine_not_running : assert (!(m_job_ready && running) || job_done);
      done_only_when_running : assert (!job_done || running);
    end
  end

  // Reachability of the cases the proof is about
  logic pushed;
  logic resumed;

  always_ff @(posedge aclk) begin
    pushed  <= push;
    resumed <= resume && halted;
  end

  always_comb begin
    if (started && aresetn) begin
      back_to_back : cover (start && (idle_wait == 2'd1));
      start_on_push : cover (start && pushed && (count == COUNT_W'(1)));
      resumed_start : cover (start && resumed);
    end
  end

endmodule
