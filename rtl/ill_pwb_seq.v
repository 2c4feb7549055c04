// Descriptor and sequencer

`include "ill_pwb_defs.vh"

module ill_pwb_seq (
    input wire aclk,
    input wire aresetn,

    // Job start and completion
    input wire s_job_valid,
    output wire s_job_ready,
    input wire [`ILL_ADDR_W-1:0] s_job_addr,
    output wire job_done,
    output wire [`ILL_PWB_TAG_W-1:0] done_tag,
    output wire [`ILL_PWB_DONE_STATUS_W-1:0] done_status,
    output wire [`ILL_PWB_SATURATED_W-1:0] done_saturated,
    output wire [`ILL_ADDR_W-1:0] done_err_addr,

    // Entry check and band plan
    output wire checking,
    output wire plan_valid,
    output wire [`ILL_PWB_ROWS_W-1:0] plan_rows,
    output wire [`ILL_PWB_BANDS_W-1:0] plan_bands,
    output wire count_fill,

    // Job configuration
    output wire [`ILL_PWB_CFG_W-1:0] cfg,
    output wire [`ILL_PWB_APOD_W-1:0] cfg_apod,
    output wire job_flush,

    // Descriptor read
    output wire m_desc_valid,
    input wire m_desc_ready,
    output wire [`ILL_ADDR_W-1:0] m_desc_addr,
    input wire s_desc_beat_valid,
    input wire [`ILL_AXI_DATA_W-1:0] s_desc_beat_data,
    input wire s_desc_beat_last,

    // Fills
    output wire m_fill_valid,
    input wire m_fill_ready,
    output wire [`ILL_PWB_FD_W-1:0] m_fill_data,
    input wire fill_done,

    // Passes and half ownership
    output wire m_pass_valid,
    input wire m_pass_ready,
    output wire [`ILL_PWB_PD_W-1:0] m_pass_data,
    output wire m_cpass_valid,
    input wire m_cpass_ready,
    output wire [`ILL_PWB_PD_W-1:0] m_cpass_data,
    output wire [1:0] half_filled,
    input wire [1:0] half_release,

    // Output segments and completion
    output wire m_seg_valid,
    input wire m_seg_ready,
    output wire [`ILL_PWB_SD_W-1:0] m_seg_data,
    input wire out_done,
    input wire dma_error,
    input wire [`ILL_PWB_ERR_W-1:0] dma_error_data,
    input wire dma_quiet,
    input wire [`ILL_PWB_SATURATED_W-1:0] saturated
);

  localparam ADDR_W = `ILL_ADDR_W;
  localparam CODE_W = `ILL_PWB_CODE_W;

  // Job states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_FETCH = 3'd1;
  localparam [STATE_W-1:0] STATE_CHECK = 3'd2;
  localparam [STATE_W-1:0] STATE_PLAN = 3'd3;
  localparam [STATE_W-1:0] STATE_RUN = 3'd4;
  localparam [STATE_W-1:0] STATE_ABORT = 3'd5;
  localparam [STATE_W-1:0] STATE_FLUSH = 3'd6;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg job_ready_reg;
  reg checking_reg;
  reg desc_valid_reg;
  reg [ADDR_W-1:0] desc_addr_reg;
  reg flush_reg;
  reg [`ILL_PWB_ERR_W-1:0] error_reg;
  reg fetch_error_reg;

  // Completion record
  reg done_reg;
  reg [CODE_W-1:0] done_code_reg;
  reg [`ILL_PWB_ERR_W-1:0] done_error_reg;
  reg [`ILL_PWB_SATURATED_W-1:0] done_saturated_reg;
  reg [`ILL_PWB_TAG_W-1:0] done_tag_reg;
  reg plan_valid_reg;
  reg [`ILL_PWB_ROWS_W-1:0] plan_rows_reg;
  reg [`ILL_PWB_BANDS_W-1:0] plan_bands_reg;

  reg finish;
  reg [CODE_W-1:0] finish_code;

  // Job fields
  wire checked;
  wire [CODE_W-1:0] check_code;
  wire [`ILL_PWB_TAG_W-1:0] tag;
  wire [`ILL_PWB_ANGLE_W-1:0] angle_last;
  wire q2;
  wire [`ILL_PWB_SHIFT_W-1:0] shift;
  wire [`ILL_PWB_ROUND_W-1:0] round;
  wire [ADDR_W-1:0] ch_base;
  wire [`ILL_PWB_LSTRIDE_W-1:0] line_stride;
  wire [`ILL_PWB_ASTRIDE_W-1:0] angle_stride;
  wire [`ILL_PWB_SAMPLES_W-1:0] samples;
  wire [`ILL_PWB_T0_W-1:0] t0;
  wire [`ILL_PWB_PITCH_W-1:0] pitch;
  wire [`ILL_PWB_XPOS_W-1:0] x_first;
  wire [`ILL_PWB_COLUMN_W-1:0] column_last;
  wire [`ILL_PWB_PASS_W-1:0] pass_last;
  wire [`ILL_PWB_ROW_W-1:0] row_first;
  wire [`ILL_PWB_ROW_W-1:0] row_last;
  wire [`ILL_PWB_ROWS_W-1:0] band_limit;
  wire [`ILL_PWB_AMIN16_W-1:0] amin16;
  wire [`ILL_PWB_SLOPE_W-1:0] slope;
  wire [`ILL_PWB_XPOS_W-1:0] span16;
  wire [ADDR_W-1:0] out_base;
  wire [`ILL_PWB_LSTRIDE_W-1:0] out_stride;
  wire [`ILL_PWB_APOD_W-1:0] apod;
  wire [`ILL_PWB_ANGLE_BUS_W-1:0] angle_fields;

  // Planner
  wire plan_done;
  wire plan_fail;
  wire [`ILL_PWB_ROWS_W-1:0] plan_first_rows;
  wire [`ILL_PWB_BANDS_W-1:0] plan_band_count;
  wire entry_valid;
  wire entry_ready;
  wire [`ILL_PWB_PE_W-1:0] entry_data;

  wire job_take = s_job_valid && job_ready_reg && aresetn;
  wire beat_take = s_desc_beat_valid && (state_reg == STATE_FETCH) && !dma_error;
  wire plan_good = (state_reg == STATE_PLAN) && plan_done && !plan_fail;
  wire plan_start = ((state_reg == STATE_CHECK) && checked && (check_code == `ILL_PWB_CODE_DONE)) || plan_good;
  wire clear = job_take || flush_reg;
  wire aborting = (state_reg == STATE_ABORT) || (state_reg == STATE_FLUSH);
  wire error_taken = dma_error && (state_reg != STATE_IDLE) && !aborting;
  wire halt = aborting || error_taken;

  // Step the job
  always @(*) begin
    state_next = state_reg;
    finish = 1'b0;
    finish_code = `ILL_PWB_CODE_DONE;
    case (state_reg)
      STATE_IDLE: begin
        if (job_take) begin
          state_next = STATE_FETCH;
        end
      end
      STATE_FETCH: begin
        if (s_desc_beat_valid && s_desc_beat_last) begin
          state_next = STATE_CHECK;
        end
      end
      STATE_CHECK: begin
        if (checked) begin
          if (check_code == `ILL_PWB_CODE_DONE) begin
            state_next = STATE_PLAN;
          end else begin
            state_next = STATE_IDLE;
            finish = 1'b1;
            finish_code = check_code;
          end
        end
      end
      STATE_PLAN: begin
        if (plan_done) begin
          if (plan_fail) begin
            state_next = STATE_IDLE;
            finish = 1'b1;
            finish_code = `ILL_PWB_CODE_ROW_FIT;
          end else begin
            state_next = STATE_RUN;
          end
        end
      end
      STATE_RUN: begin
        if (out_done) begin
          state_next = STATE_IDLE;
          finish = 1'b1;
        end
      end
      STATE_ABORT: begin
        if (dma_quiet) begin
          state_next = STATE_FLUSH;
        end
      end
      default: begin
        state_next = STATE_IDLE;
        finish = 1'b1;
        finish_code = `ILL_PWB_CODE_ABORTED;
      end
    endcase

    // Abort on the first error of the job, whatever the step
    if (error_taken) begin
      state_next = STATE_ABORT;
      finish = 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      state_reg <= STATE_IDLE;
      job_ready_reg <= 1'b0;
      checking_reg <= 1'b0;
      flush_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      job_ready_reg <= (state_next == STATE_IDLE);
      flush_reg <= (state_reg == STATE_ABORT) && dma_quiet;
      if (job_take) begin
        checking_reg <= 1'b1;
      end else if (finish || plan_good) begin
        checking_reg <= 1'b0;
      end
    end
  end

  // Request the descriptor
  always @(posedge aclk) begin
    if (!aresetn) begin
      desc_valid_reg <= 1'b0;
    end else if (job_take) begin
      desc_valid_reg <= 1'b1;
    end else if (m_desc_ready || flush_reg) begin
      desc_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (job_take) begin
      desc_addr_reg <= s_job_addr;
    end
  end

  // Keep the first error
  always @(posedge aclk) begin
    if (error_taken) begin
      error_reg <= dma_error_data;
    end
  end

  // Note an error of the descriptor read, whose record carries tag zero
  always @(posedge aclk) begin
    if (!aresetn || job_take) begin
      fetch_error_reg <= 1'b0;
    end else if (error_taken && (state_reg != STATE_RUN)) begin
      fetch_error_reg <= 1'b1;
    end
  end

  // Capture the descriptor and apply the entry rules
  ill_pwb_seq_entry u_entry (
      .aclk(aclk),
      .aresetn(aresetn),
      .start(job_take),
      .beat_take(beat_take),
      .beat_data(s_desc_beat_data),
      .beat_last(s_desc_beat_last),
      .checked(checked),
      .code(check_code),
      .tag(tag),
      .angle_last(angle_last),
      .q2(q2),
      .shift(shift),
      .round(round),
      .ch_base(ch_base),
      .line_stride(line_stride),
      .angle_stride(angle_stride),
      .samples(samples),
      .t0(t0),
      .pitch(pitch),
      .x_first(x_first),
      .column_last(column_last),
      .pass_last(pass_last),
      .row_first(row_first),
      .row_last(row_last),
      .band_limit(band_limit),
      .amin16(amin16),
      .slope(slope),
      .span16(span16),
      .out_base(out_base),
      .out_stride(out_stride),
      .apod(apod),
      .angle_fields(angle_fields)
  );

  // Plan every band once to check the job, then again band by band to run it
  ill_pwb_seq_plan u_plan (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(clear),
      .start(plan_start),
      .emit(plan_good),
      .angle_last(angle_last),
      .column_last(column_last),
      .row_first(row_first),
      .row_last(row_last),
      .band_limit(band_limit),
      .slope(slope),
      .amin16(amin16),
      .span16(span16),
      .t0(t0),
      .samples(samples),
      .angle_fields(angle_fields),
      .done(plan_done),
      .fail(plan_fail),
      .first_rows(plan_first_rows),
      .bands(plan_band_count),
      .m_entry_valid(entry_valid),
      .m_entry_ready(entry_ready),
      .m_entry_data(entry_data)
  );

  // Issue fills, passes and segments
  ill_pwb_seq_order u_order (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(clear),
      .halt(halt),
      .q2(q2),
      .pitch(pitch),
      .x_first(x_first),
      .column_last(column_last),
      .pass_last(pass_last),
      .row_first(row_first),
      .samples(samples),
      .ch_base(ch_base),
      .line_stride(line_stride),
      .angle_stride(angle_stride),
      .out_base(out_base),
      .out_stride(out_stride),
      .angle_fields(angle_fields),
      .s_entry_valid(entry_valid),
      .s_entry_ready(entry_ready),
      .s_entry_data(entry_data),
      .m_fill_valid(m_fill_valid),
      .m_fill_ready(m_fill_ready),
      .m_fill_data(m_fill_data),
      .fill_done(fill_done),
      .half_filled(half_filled),
      .half_release(half_release),
      .count_fill(count_fill),
      .m_pass_valid(m_pass_valid),
      .m_pass_ready(m_pass_ready),
      .m_pass_data(m_pass_data),
      .m_cpass_valid(m_cpass_valid),
      .m_cpass_ready(m_cpass_ready),
      .m_cpass_data(m_cpass_data),
      .m_seg_valid(m_seg_valid),
      .m_seg_ready(m_seg_ready),
      .m_seg_data(m_seg_data)
  );

  // Report the plan of an accepted job
  always @(posedge aclk) begin
    if (!aresetn) begin
      plan_valid_reg <= 1'b0;
    end else begin
      plan_valid_reg <= plan_good;
    end
  end

  always @(posedge aclk) begin
    if (plan_good) begin
      plan_rows_reg  <= plan_first_rows;
      plan_bands_reg <= plan_band_count;
    end
  end

  // Complete the job. Only a legal job that ran reports its saturation, and
  // only an aborted one its error.
  wire finish_legal = (finish_code == `ILL_PWB_CODE_DONE);
  wire finish_aborted = (finish_code == `ILL_PWB_CODE_ABORTED);

  always @(posedge aclk) begin
    if (!aresetn) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= finish;
    end
  end

  always @(posedge aclk) begin
    if (finish) begin
      done_code_reg <= finish_code;
      done_tag_reg <= fetch_error_reg ? {`ILL_PWB_TAG_W{1'b0}} : tag;
      done_error_reg <= finish_aborted ? error_reg : {`ILL_PWB_ERR_W{1'b0}};
      done_saturated_reg <= finish_legal ? saturated : {`ILL_PWB_SATURATED_W{1'b0}};
    end
  end

  // Hold the handshakes and pulses low from the first cycle of reset
  assign s_job_ready = job_ready_reg && aresetn;
  assign job_done = done_reg && aresetn;
  assign done_tag = done_tag_reg;
  assign done_status = {
    done_error_reg[`ILL_PWB_ERR_WRITE], done_error_reg[`ILL_PWB_ERR_RESP], done_code_reg
  };
  assign done_saturated = done_saturated_reg;
  assign done_err_addr = done_error_reg[`ILL_PWB_ERR_ADDR];
  assign checking = checking_reg;
  assign plan_valid = plan_valid_reg && aresetn;
  assign plan_rows = plan_rows_reg;
  assign plan_bands = plan_bands_reg;
  assign job_flush = flush_reg && aresetn;
  assign m_desc_valid = desc_valid_reg && aresetn;
  assign m_desc_addr = desc_addr_reg;

  // Configuration, held from the check until the next job's descriptor
  assign cfg[`ILL_PWB_CFG_PITCH] = pitch;
  assign cfg[`ILL_PWB_CFG_Q2] = q2;
  assign cfg[`ILL_PWB_CFG_SAMPLES] = samples;
  assign cfg[`ILL_PWB_CFG_T0] = t0;
  assign cfg[`ILL_PWB_CFG_AMIN16] = amin16;
  assign cfg[`ILL_PWB_CFG_SLOPE] = slope;
  assign cfg[`ILL_PWB_CFG_ROUND] = round;
  assign cfg[`ILL_PWB_CFG_SHIFT] = shift;
  assign cfg_apod = apod;

endmodule
