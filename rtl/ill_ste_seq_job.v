// Job and level control

`include "ill_ste_defs.vh"

module ill_ste_seq_job (
    input wire aclk,
    input wire aresetn,

    // Job stream and completion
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
    input wire array_busy,

    // Write descriptor and DMA status
    output wire m_wr_desc_valid,
    input wire m_wr_desc_ready,
    output wire [`ILL_WRD_W-1:0] m_wr_desc_data,
    input wire dma_error,
    input wire [`ILL_ERR_W-1:0] dma_error_data,
    input wire dma_quiet,
    input wire wr_done,
    output wire [`ILL_SC_W-1:0] strain_cfg,

    // Kernel results
    input wire s_result_valid,
    output wire s_result_ready,
    input wire [`ILL_KR_W-1:0] s_result_data,
    output wire m_result_valid,
    input wire m_result_ready,
    output wire [`ILL_KR_W-1:0] m_result_data,

    // Field writes
    output wire field_wr_valid,
    output wire field_wr_select,
    output wire [$clog2(`ILL_FIELD_DEPTH)-1:0] field_wr_addr,
    output wire [`ILL_FIELD_W-1:0] field_wr_data,

    // Job parameters
    output wire issue_enable,
    output wire [`ILL_ADDR_W-1:0] frame_a,
    output wire [`ILL_ADDR_W-1:0] frame_b,
    output wire [`ILL_STRIDE_W-1:0] stride,
    output wire [`ILL_SAMPLES_W-1:0] frame_samples,
    output wire [`ILL_LINES_W-1:0] frame_last_line,
    output wire [`ILL_SAMPLES_W-1:0] grid_z,
    output wire [`ILL_LINES_W-1:0] grid_x,
    output wire [`ILL_GRID_STEP_Z_W-1:0] step_z,
    output wire [`ILL_GRID_STEP_X_W-1:0] step_x,
    output wire [`ILL_GRID_N_W-1:0] count_z,
    output wire [`ILL_GRID_N_W-1:0] count_x,
    output wire [`ILL_MEAN_W-1:0] mean_window,

    // Level parameters
    output wire level_start,
    output wire first_level,
    output wire read_select,
    output wire [`ILL_DLOG_W-1:0] level_dlog,
    output wire [`ILL_DLOG_W-1:0] previous_dlog,
    output wire [`ILL_KA_W-1:0] level_ka,
    output wire [`ILL_KL_W-1:0] level_kl,
    output wire [`ILL_SA_W-1:0] level_sa,
    output wire [`ILL_SL_W-1:0] level_sl,
    output wire [`ILL_SAMPLES_W-1:0] level_last_sample
);

  localparam COUNTER_W = 32;
  localparam FIELD_ADDR_W = $clog2(`ILL_FIELD_DEPTH);
  localparam PRODUCT_W = 2 * `ILL_GRID_N_W;

  // States
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_SETUP = 3'd1;
  localparam [STATE_W-1:0] STATE_WRITE_DESC = 3'd2;
  localparam [STATE_W-1:0] STATE_LEVEL_SELECT = 3'd3;
  localparam [STATE_W-1:0] STATE_LEVEL_RUN = 3'd4;
  localparam [STATE_W-1:0] STATE_FINISH = 3'd5;
  localparam [STATE_W-1:0] STATE_ABORT_WAIT = 3'd6;
  localparam [STATE_W-1:0] STATE_ABORT_FLUSH = 3'd7;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  // The registers keep the tag, so its bits are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`ILL_JOB_W-1:0] job_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ILL_LEVEL_W-1:0] level_reg;
  reg [`ILL_LEVEL_W-1:0] level_final_reg;
  reg finest_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] kernels_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] kernel_last_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] result_count_reg;
  reg [`ILL_SAMPLES_W-1:0] frame_last_sample_reg;
  reg [`ILL_LINES_W-1:0] frame_last_line_reg;
  reg [`ILL_SC_W-1:0] strain_cfg_reg;

  reg [`ILL_DLOG_W-1:0] level_dlog_reg;
  reg [`ILL_KA_W-1:0] level_ka_reg;
  reg [`ILL_KL_W-1:0] level_kl_reg;
  reg [`ILL_SA_W-1:0] level_sa_reg;
  reg [`ILL_SL_W-1:0] level_sl_reg;
  reg [`ILL_DLOG_W-1:0] previous_dlog_reg;
  reg [`ILL_SAMPLES_W-1:0] level_last_sample_reg;
  reg level_start_reg;

  reg wr_desc_valid_reg;
  reg flush_reg;
  reg done_reg;
  reg [1:0] outcome_reg;
  reg [`ILL_ERR_W-1:0] error_reg;

  reg [COUNTER_W-1:0] job_cycles_reg;
  reg [COUNTER_W-1:0] busy_cycles_reg;
  reg [COUNTER_W-1:0] level_cycles_reg[0:`ILL_MAX_LEVELS_RF-1];

  reg field_wr_valid_reg;
  reg field_wr_select_reg;
  reg [FIELD_ADDR_W-1:0] field_wr_addr_reg;
  reg [`ILL_FIELD_W-1:0] field_wr_data_reg;

  // A job holds at most 8,192 kernels, so the product fits the index.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] kernels_product = job_reg[`ILL_JOB_NZ] * job_reg[`ILL_JOB_NX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire job_take = s_job_valid && (state_reg == STATE_IDLE);
  wire running = (state_reg != STATE_IDLE) && (state_reg != STATE_ABORT_WAIT) && (state_reg != STATE_ABORT_FLUSH);
  wire level_active = (state_reg == STATE_LEVEL_SELECT) || (state_reg == STATE_LEVEL_RUN);
  wire forward_ready;
  wire level_running = (state_reg == STATE_LEVEL_RUN);
  wire finishing = (state_reg == STATE_FINISH);
  wire result_take = s_result_valid && s_result_ready && level_running;
  wire result_last = result_take && (result_count_reg == kernel_last_reg);

  // Select the level word, whose top bits are spare
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`ILL_LVL_W-1:0] level_word_select;
  reg [`ILL_LVL_W-1:0] final_word_select;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ILL_DLOG_W-1:0] final_dlog_select;
  always @(*) begin
    case (level_reg)
      2'd0: level_word_select = job_reg[`ILL_JOB_LEVEL0];
      2'd1: level_word_select = job_reg[`ILL_JOB_LEVEL1];
      default: level_word_select = job_reg[`ILL_JOB_LEVEL2];
    endcase
    case (level_final_reg)
      2'd0: final_word_select = job_reg[`ILL_JOB_LEVEL0];
      2'd1: final_word_select = job_reg[`ILL_JOB_LEVEL1];
      default: final_word_select = job_reg[`ILL_JOB_LEVEL2];
    endcase
    final_dlog_select = final_word_select[`ILL_LVL_DLOG];
  end

  // Step the job
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (s_job_valid) begin
          state_next = STATE_SETUP;
        end
      end
      STATE_SETUP: begin
        state_next = STATE_WRITE_DESC;
      end
      STATE_WRITE_DESC: begin
        if (wr_desc_valid_reg && m_wr_desc_ready) begin
          state_next = STATE_LEVEL_SELECT;
        end
      end
      STATE_LEVEL_SELECT: begin
        state_next = STATE_LEVEL_RUN;
      end
      STATE_LEVEL_RUN: begin
        if (result_last) begin
          state_next = finest_reg ? STATE_FINISH : STATE_LEVEL_SELECT;
        end
      end
      STATE_FINISH: begin
        if (wr_done) begin
          state_next = STATE_IDLE;
        end
      end
      STATE_ABORT_WAIT: begin
        if (dma_quiet) begin
          state_next = STATE_ABORT_FLUSH;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
    if (running && dma_error) begin
      state_next = STATE_ABORT_WAIT;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Capture the job
  always @(posedge aclk) begin
    if (job_take) begin
      job_reg <= s_job_data;
    end
  end

  // Derive job constants
  always @(posedge aclk) begin
    if (state_reg == STATE_SETUP) begin
      kernels_reg <= kernels_product[`ILL_KERNEL_IDX_W-1:0];
      frame_last_sample_reg <= job_reg[`ILL_JOB_SAMPLES] - 1'b1;
      frame_last_line_reg <= job_reg[`ILL_JOB_LINES] - 1'b1;
      level_final_reg <= job_reg[`ILL_JOB_LEVELS] - 1'b1;
    end
    if (state_reg == STATE_WRITE_DESC) begin
      kernel_last_reg <= kernels_reg - 1'b1;
    end
  end

  // Hold the strain configuration, reset because the estimator walks columns from it
  always @(posedge aclk) begin
    if (!aresetn) begin
      strain_cfg_reg <= {`ILL_SC_W{1'b0}};
    end else if (state_reg == STATE_WRITE_DESC) begin
      strain_cfg_reg[`ILL_SC_NZ] <= job_reg[`ILL_JOB_NZ];
      strain_cfg_reg[`ILL_SC_NX] <= job_reg[`ILL_JOB_NX];
      strain_cfg_reg[`ILL_SC_STEP_Z] <= job_reg[`ILL_JOB_STEP_Z];
      strain_cfg_reg[`ILL_SC_DLOG] <= final_dlog_select;
      strain_cfg_reg[`ILL_SC_WIN] <= job_reg[`ILL_JOB_STRAIN_WIN];
      strain_cfg_reg[`ILL_SC_THRESHOLD] <= job_reg[`ILL_JOB_THRESHOLD];
    end
  end

  // Walk the levels
  always @(posedge aclk) begin
    if (!aresetn) begin
      level_reg <= {`ILL_LEVEL_W{1'b0}};
      level_start_reg <= 1'b0;
    end else begin
      level_start_reg <= (state_reg == STATE_LEVEL_SELECT) && !dma_error;
      if (job_take) begin
        level_reg <= {`ILL_LEVEL_W{1'b0}};
      end else if (result_last && !finest_reg) begin
        level_reg <= level_reg + 1'b1;
      end
    end
  end

  // Latch the level parameters
  always @(posedge aclk) begin
    if (state_reg == STATE_LEVEL_SELECT) begin
      level_dlog_reg <= level_word_select[`ILL_LVL_DLOG];
      level_ka_reg <= level_word_select[`ILL_LVL_KA];
      level_kl_reg <= level_word_select[`ILL_LVL_KL];
      level_sa_reg <= level_word_select[`ILL_LVL_SA];
      level_sl_reg <= level_word_select[`ILL_LVL_SL];
      previous_dlog_reg <= level_dlog_reg;
      level_last_sample_reg <= frame_last_sample_reg >> level_word_select[`ILL_LVL_DLOG];
      finest_reg <= (level_reg == level_final_reg);
    end
  end

  // Present the write descriptor
  always @(posedge aclk) begin
    if (!aresetn || flush_reg) begin
      wr_desc_valid_reg <= 1'b0;
    end else if (state_reg == STATE_SETUP) begin
      wr_desc_valid_reg <= 1'b1;
    end else if (m_wr_desc_ready) begin
      wr_desc_valid_reg <= 1'b0;
    end
  end

  // Count results of the level
  always @(posedge aclk) begin
    if (!aresetn) begin
      result_count_reg <= {`ILL_KERNEL_IDX_W{1'b0}};
    end else if ((state_reg == STATE_LEVEL_SELECT) || (state_reg == STATE_IDLE)) begin
      result_count_reg <= {`ILL_KERNEL_IDX_W{1'b0}};
    end else if (result_take) begin
      result_count_reg <= result_count_reg + 1'b1;
    end
  end

  // Write coarse results to the field
  always @(posedge aclk) begin
    if (!aresetn || flush_reg) begin
      field_wr_valid_reg <= 1'b0;
    end else begin
      field_wr_valid_reg <= result_take && !finest_reg;
    end
  end

  always @(posedge aclk) begin
    if (result_take) begin
      field_wr_select_reg <= level_reg[0];
      field_wr_addr_reg <= result_count_reg[FIELD_ADDR_W-1:0];
      field_wr_data_reg[`ILL_FIELD_DISP_A] <= s_result_data[`ILL_KR_DISP_A];
      field_wr_data_reg[`ILL_FIELD_DISP_L] <= s_result_data[`ILL_KR_DISP_L];
    end
  end

  // Forward finest results
  ill_skid #(
      .WIDTH(`ILL_KR_W)
  ) u_result_skid (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush_reg),
      .s_valid(s_result_valid && level_running && finest_reg),
      .s_ready(forward_ready),
      .s_data(s_result_data),
      .m_valid(m_result_valid),
      .m_ready(m_result_ready),
      .m_data(m_result_data)
  );

  // Results arriving after an error are dropped.
  assign s_result_ready = level_running ? (!finest_reg || forward_ready) : (state_reg == STATE_ABORT_WAIT);

  // Record the error, flush and complete
  always @(posedge aclk) begin
    if (!aresetn) begin
      flush_reg <= 1'b0;
      done_reg <= 1'b0;
      outcome_reg <= `ILL_OUTCOME_NONE;
      error_reg <= {`ILL_ERR_W{1'b0}};
    end else begin
      flush_reg <= (state_reg == STATE_ABORT_WAIT) && dma_quiet;
      done_reg  <= 1'b0;
      if (job_take) begin
        outcome_reg <= `ILL_OUTCOME_NONE;
        error_reg   <= {`ILL_ERR_W{1'b0}};
      end
      if (running && dma_error) begin
        error_reg <= dma_error_data;
      end
      if (finishing && wr_done && !dma_error) begin
        done_reg <= 1'b1;
        outcome_reg <= `ILL_OUTCOME_DONE;
      end
      if (state_reg == STATE_ABORT_FLUSH) begin
        done_reg <= 1'b1;
        outcome_reg <= `ILL_OUTCOME_ABORTED;
      end
    end
  end

  // Count cycles
  integer level_index;
  always @(posedge aclk) begin
    if (!aresetn || job_take) begin
      job_cycles_reg  <= {COUNTER_W{1'b0}};
      busy_cycles_reg <= {COUNTER_W{1'b0}};
      for (level_index = 0; level_index < `ILL_MAX_LEVELS_RF; level_index = level_index + 1) begin
        level_cycles_reg[level_index] <= {COUNTER_W{1'b0}};
      end
    end else if (state_reg != STATE_IDLE) begin
      job_cycles_reg <= job_cycles_reg + 1'b1;
      if (array_busy) begin
        busy_cycles_reg <= busy_cycles_reg + 1'b1;
      end
      for (level_index = 0; level_index < `ILL_MAX_LEVELS_RF; level_index = level_index + 1) begin
        if (level_active && (level_reg == level_index[`ILL_LEVEL_W-1:0])) begin
          level_cycles_reg[level_index] <= level_cycles_reg[level_index] + 1'b1;
        end
      end
    end
  end

  // Outputs
  assign s_job_ready = (state_reg == STATE_IDLE);
  assign job_done = done_reg;
  assign job_done_outcome = outcome_reg;
  assign job_done_err_resp = error_reg[`ILL_ERR_RESP];
  assign job_done_err_write = error_reg[`ILL_ERR_WRITE];
  assign job_done_err_addr = error_reg[`ILL_ERR_ADDR];
  assign job_cycles = job_cycles_reg;
  assign busy_cycles = busy_cycles_reg;
  assign level0_cycles = level_cycles_reg[0];
  assign level1_cycles = level_cycles_reg[1];
  assign level2_cycles = level_cycles_reg[2];
  assign job_flush = flush_reg;

  assign m_wr_desc_valid = wr_desc_valid_reg;
  assign m_wr_desc_data[`ILL_WRD_ADDR] = job_reg[`ILL_JOB_RESULT];
  assign m_wr_desc_data[`ILL_WRD_RECORDS] = kernels_reg;
  assign strain_cfg = strain_cfg_reg;

  assign field_wr_valid = field_wr_valid_reg;
  assign field_wr_select = field_wr_select_reg;
  assign field_wr_addr = field_wr_addr_reg;
  assign field_wr_data = field_wr_data_reg;

  // Nothing new is issued from the cycle of an error on.
  assign issue_enable = ((state_reg == STATE_LEVEL_SELECT) || (state_reg == STATE_LEVEL_RUN) || (state_reg == STATE_FINISH)) && !dma_error;
  assign frame_a = job_reg[`ILL_JOB_FRAME_A];
  assign frame_b = job_reg[`ILL_JOB_FRAME_B];
  assign stride = job_reg[`ILL_JOB_STRIDE];
  assign frame_samples = job_reg[`ILL_JOB_SAMPLES];
  assign frame_last_line = frame_last_line_reg;
  assign grid_z = job_reg[`ILL_JOB_GRID_Z];
  assign grid_x = {1'b0, job_reg[`ILL_JOB_GRID_X]};
  assign step_z = job_reg[`ILL_JOB_STEP_Z];
  assign step_x = job_reg[`ILL_JOB_STEP_X];
  assign count_z = job_reg[`ILL_JOB_NZ];
  assign count_x = job_reg[`ILL_JOB_NX];
  assign mean_window = job_reg[`ILL_JOB_MEAN];

  assign level_start = level_start_reg;
  assign first_level = (level_reg == {`ILL_LEVEL_W{1'b0}});
  assign read_select = ~level_reg[0];
  assign level_dlog = level_dlog_reg;
  assign previous_dlog = previous_dlog_reg;
  assign level_ka = level_ka_reg;
  assign level_kl = level_kl_reg;
  assign level_sa = level_sa_reg;
  assign level_sl = level_sl_reg;
  assign level_last_sample = level_last_sample_reg;

endmodule
