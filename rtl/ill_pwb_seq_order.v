// Fill, pass and segment issue

`include "ill_pwb_defs.vh"

module ill_pwb_seq_order (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire halt,

    // Job
    input wire q2,
    input wire [`ILL_PWB_PITCH_W-1:0] pitch,
    input wire [`ILL_PWB_XPOS_W-1:0] x_first,
    input wire [`ILL_PWB_COLUMN_W-1:0] column_last,
    input wire [`ILL_PWB_PASS_W-1:0] pass_last,
    input wire [`ILL_PWB_ROW_W-1:0] row_first,
    input wire [`ILL_PWB_SAMPLES_W-1:0] samples,
    input wire [`ILL_ADDR_W-1:0] ch_base,
    input wire [`ILL_PWB_LSTRIDE_W-1:0] line_stride,
    input wire [`ILL_PWB_ASTRIDE_W-1:0] angle_stride,
    input wire [`ILL_ADDR_W-1:0] out_base,
    input wire [`ILL_PWB_LSTRIDE_W-1:0] out_stride,
    input wire [`ILL_PWB_ANGLE_BUS_W-1:0] angle_fields,

    // Band plan entries
    input wire s_entry_valid,
    output wire s_entry_ready,
    input wire [`ILL_PWB_PE_W-1:0] s_entry_data,

    // Fills and half ownership
    output wire m_fill_valid,
    input wire m_fill_ready,
    output wire [`ILL_PWB_FD_W-1:0] m_fill_data,
    input wire fill_done,
    output wire [1:0] half_filled,
    input wire [1:0] half_release,
    output wire count_fill,

    // Passes
    output wire m_pass_valid,
    input wire m_pass_ready,
    output wire [`ILL_PWB_PD_W-1:0] m_pass_data,
    output wire m_cpass_valid,
    input wire m_cpass_ready,
    output wire [`ILL_PWB_PD_W-1:0] m_cpass_data,

    // Output segments
    output wire m_seg_valid,
    input wire m_seg_ready,
    output wire [`ILL_PWB_SD_W-1:0] m_seg_data
);

  localparam ADDR_W = `ILL_ADDR_W;
  localparam TX_W = `ILL_PWB_TX_W;
  localparam KLO_W = `ILL_PWB_KIDX_W;
  localparam KSTART_W = `ILL_PWB_SAMPLES_W;
  localparam COUNT_W = 10;
  localparam FIELDS_W = `ILL_PWB_ANGLE_FIELDS_W;
  localparam ROW_A_LO = `ILL_PWB_ROW_A_W;
  localparam COL_A_LO = 2 * `ILL_PWB_ROW_A_W;
  localparam QUEUE_W = `ILL_PWB_PE_W + 1;
  localparam COLUMN_W = `ILL_PWB_COLUMN_W + 2;
  localparam XSTEP_W = `ILL_PWB_PITCH_W + 2;
  localparam STRIDE_STEP_W = `ILL_PWB_LSTRIDE_W + 2;
  localparam [KLO_W-1:0] HALF_SAMPLES = `ILL_PWB_HALF_SAMPLES;

  // Fill steps
  localparam FILL_W = 2;
  localparam [FILL_W-1:0] FILL_TAKE = 2'd0;
  localparam [FILL_W-1:0] FILL_RANGE = 2'd1;
  localparam [FILL_W-1:0] FILL_ISSUE = 2'd2;

  // Pass steps
  localparam PASS_W = 2;
  localparam [PASS_W-1:0] PASS_TAKE = 2'd0;
  localparam [PASS_W-1:0] PASS_LOAD = 2'd1;
  localparam [PASS_W-1:0] PASS_PREPARE = 2'd2;
  localparam [PASS_W-1:0] PASS_ISSUE = 2'd3;

  reg [FILL_W-1:0] fill_state_reg;
  reg [`ILL_PWB_PE_W-1:0] fill_entry_reg;
  reg [ADDR_W-1:0] angle_base_reg;
  reg [KLO_W-1:0] k_start_reg;
  reg [KLO_W-1:0] k_stop_reg;
  reg fill_half_reg;
  reg [1:0] owned_reg;
  reg [1:0] half_filled_reg;
  reg done_half_reg;
  reg [1:0] outstanding_reg;
  reg fill_valid_reg;
  reg [`ILL_PWB_FD_W-1:0] fill_next_reg;
  reg [`ILL_PWB_FD_W-1:0] fill_data_reg;

  reg [PASS_W-1:0] pass_state_reg;
  reg [`ILL_PWB_PE_W-1:0] pass_entry_reg;
  reg pass_half_reg;
  reg [`ILL_PWB_ROW_A_W-1:0] row_a_reg;
  reg [`ILL_PWB_COL_A_W-1:0] col_a_reg;
  reg [TX_W-1:0] col_a_triple_reg;
  reg [TX_W-1:0] tx0_reg;
  reg [TX_W-1:0] lane_tx_reg;
  reg [ADDR_W-1:0] seg0_reg;
  reg [ADDR_W-1:0] seg1_reg;
  reg [`ILL_PWB_XPOS_W-1:0] x_reg;
  reg [COLUMN_W-1:0] column_reg;
  reg lane1_reg;
  reg [`ILL_PWB_PASS_W-1:0] pass_index_reg;
  reg pass_valid_reg;
  reg cpass_valid_reg;
  reg [`ILL_PWB_PD_W-1:0] pass_data_reg;
  reg seg_valid_reg;
  reg [`ILL_PWB_SD_W-1:0] seg_data_reg;

  // Job steps
  reg [XSTEP_W-1:0] x_step_short_reg;
  reg [XSTEP_W-1:0] x_step_long_reg;
  reg [STRIDE_STEP_W-1:0] stride_short_reg;
  reg [STRIDE_STEP_W-1:0] stride_long_reg;
  reg [STRIDE_STEP_W-1:0] lane_stride_reg;
  reg [COLUMN_W-1:0] lane1_limit_reg;

  wire queue_in_ready;
  wire queue_valid;

  // The pass queue's fill level is not needed, its ready says enough.
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [QUEUE_W-1:0] queue_data;

  // Column steps between lane-0 columns: 2 for q = 1, and 1 then 3 for q = 2
  always @(posedge aclk) begin
    x_step_short_reg <= q2 ? {3'd0, pitch[`ILL_PWB_PITCH_W-1:1]} : {1'b0, pitch, 1'b0};
    x_step_long_reg <= q2 ? ({2'd0, pitch} + {3'd0, pitch[`ILL_PWB_PITCH_W-1:1]}) : {1'b0, pitch, 1'b0};
    stride_short_reg <= q2 ? {2'd0, out_stride} : {1'b0, out_stride, 1'b0};
    stride_long_reg <= q2 ? ({2'd0, out_stride} + {1'b0, out_stride, 1'b0}) : {1'b0, out_stride, 1'b0};
    lane_stride_reg <= q2 ? {1'b0, out_stride, 1'b0} : {2'd0, out_stride};
    lane1_limit_reg <= {2'b00, column_last} - (q2 ? 10'd2 : 10'd1);
  end

  // Fill range of the entry: samples klo_c to klo_c + 511 that exist. The
  // planner clips klo_c at sample 0.
  wire [`ILL_PWB_PE_W-1:0] entry = s_entry_data;
  wire [KLO_W-1:0] entry_klo = entry[`ILL_PWB_PE_KLO];
  wire [KLO_W-1:0] entry_top = entry_klo + HALF_SAMPLES;
  wire [KLO_W-1:0] samples_wide = {{(KLO_W - KSTART_W) {1'b0}}, samples};
  wire entry_top_beyond = (entry_top > samples_wide);
  wire fill_take = (fill_state_reg == FILL_TAKE) && s_entry_valid;

  always @(posedge aclk) begin
    if (fill_take) begin
      fill_entry_reg <= entry;
      k_start_reg <= entry_klo;
      k_stop_reg <= entry_top_beyond ? samples_wide : entry_top;
      if (entry[`ILL_PWB_PE_FIRST_ANGLE]) begin
        angle_base_reg <= ch_base;
      end else begin
        angle_base_reg <= angle_base_reg + {{(ADDR_W - `ILL_PWB_ASTRIDE_W) {1'b0}}, angle_stride};
      end
    end
  end

  // Address of sample k_start of channel 0, and the count
  wire [COUNT_W-1:0] fill_count = k_stop_reg[COUNT_W-1:0] - k_start_reg[COUNT_W-1:0];
  wire fill_empty = (k_stop_reg <= k_start_reg);
  wire [ADDR_W-1:0] k_start_bytes = {
    {(ADDR_W - KSTART_W - 1) {1'b0}}, k_start_reg[KSTART_W-1:0], 1'b0
  };

  always @(posedge aclk) begin
    if (fill_state_reg == FILL_RANGE) begin
      fill_next_reg[`ILL_PWB_FD_STRIDE] <= line_stride;
      fill_next_reg[`ILL_PWB_FD_HALF]   <= 1'b0;
      fill_next_reg[`ILL_PWB_FD_EMPTY]  <= fill_empty;
      if (fill_empty) begin
        fill_next_reg[`ILL_PWB_FD_ADDR]   <= angle_base_reg;
        fill_next_reg[`ILL_PWB_FD_KSTART] <= {KSTART_W{1'b0}};
        fill_next_reg[`ILL_PWB_FD_COUNT]  <= {COUNT_W{1'b0}};
      end else begin
        fill_next_reg[`ILL_PWB_FD_ADDR]   <= angle_base_reg + k_start_bytes;
        fill_next_reg[`ILL_PWB_FD_KSTART] <= k_start_reg[KSTART_W-1:0];
        fill_next_reg[`ILL_PWB_FD_COUNT]  <= fill_count;
      end
    end
  end

  // Present the fill once its half is released and the pass queue has room
  wire fill_free = !owned_reg[fill_half_reg] && (!fill_valid_reg || m_fill_ready);
  wire fill_issue = (fill_state_reg == FILL_ISSUE) && fill_free && queue_in_ready && !halt;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fill_state_reg <= FILL_TAKE;
    end else begin
      case (fill_state_reg)
        FILL_TAKE: begin
          if (s_entry_valid) begin
            fill_state_reg <= FILL_RANGE;
          end
        end
        FILL_RANGE: begin
          fill_state_reg <= FILL_ISSUE;
        end
        default: begin
          if (fill_issue) begin
            fill_state_reg <= FILL_TAKE;
          end
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fill_valid_reg <= 1'b0;
    end else if (fill_issue) begin
      fill_valid_reg <= 1'b1;
    end else if (m_fill_ready) begin
      fill_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (fill_issue) begin
      fill_data_reg <= fill_next_reg;
      fill_data_reg[`ILL_PWB_FD_HALF] <= fill_half_reg;
    end
  end

  // Track the halves: owned from the fill until its release, filled from
  // fill_done until its release
  wire fill_accept = fill_valid_reg && m_fill_ready;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fill_half_reg <= 1'b0;
      done_half_reg <= 1'b0;
      owned_reg <= 2'b00;
      half_filled_reg <= 2'b00;
      outstanding_reg <= 2'd0;
    end else begin
      if (fill_issue) begin
        fill_half_reg <= !fill_half_reg;
      end
      if (fill_done) begin
        done_half_reg <= !done_half_reg;
      end
      owned_reg <= (owned_reg & ~half_release) | ({1'b0, fill_issue} << fill_half_reg);
      half_filled_reg <= (half_filled_reg & ~half_release) | ({1'b0, fill_done} << done_half_reg);
      outstanding_reg <= outstanding_reg + {1'b0, fill_accept} - {1'b0, fill_done};
    end
  end

  // Queue the entries whose fill is out for the pass issue
  ill_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(2)
  ) u_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(fill_issue),
      .s_ready(queue_in_ready),
      .s_data({fill_half_reg, fill_entry_reg}),
      .m_valid(queue_valid),
      .m_ready(pass_state_reg == PASS_TAKE),
      .m_data(queue_data),
      .count(queue_count)
  );

  // Take an entry and fetch its angle's fields
  wire [`ILL_PWB_ANGLE_W-1:0] pass_angle = pass_entry_reg[`ILL_PWB_PE_ANGLE];
  wire [`ILL_PWB_ROW_A_W-1:0] pass_row_a = angle_fields[FIELDS_W*pass_angle+ROW_A_LO+:`ILL_PWB_ROW_A_W];
  wire [`ILL_PWB_COL_A_W-1:0] pass_col_a = angle_fields[FIELDS_W*pass_angle+COL_A_LO+:`ILL_PWB_COL_A_W];
  wire [`ILL_PWB_ROW_W-1:0] pass_row0 = pass_entry_reg[`ILL_PWB_PE_ROW0];
  wire [`ILL_PWB_ROW_W-1:0] row_offset = pass_row0 - row_first;
  wire [ADDR_W-1:0] row_bytes = {{(ADDR_W - `ILL_PWB_ROW_W - 1) {1'b0}}, row_offset, 1'b0};
  wire [TX_W-1:0] col_a_wide = {
    {(TX_W - `ILL_PWB_COL_A_W) {col_a_reg[`ILL_PWB_COL_A_W-1]}}, col_a_reg
  };
  wire [TX_W-1:0] col_a_double = {col_a_wide[TX_W-2:0], 1'b0};
  wire pass_last_one = (pass_index_reg == pass_last);
  wire last_angle = pass_entry_reg[`ILL_PWB_PE_LAST_ANGLE];
  wire job_last = pass_entry_reg[`ILL_PWB_PE_LAST_BAND] && last_angle && pass_last_one;

  // Load a pass when both pass outputs and, on the last angle, the segment
  // output are free
  wire pass_free = (!pass_valid_reg || m_pass_ready) && (!cpass_valid_reg || m_cpass_ready);
  wire seg_free = !last_angle || !seg_valid_reg || m_seg_ready;
  wire pass_issue = (pass_state_reg == PASS_ISSUE) && pass_free && seg_free && !halt;
  wire seg_issue = pass_issue && last_angle;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      pass_state_reg <= PASS_TAKE;
    end else begin
      case (pass_state_reg)
        PASS_TAKE: begin
          if (queue_valid) begin
            pass_state_reg <= PASS_LOAD;
          end
        end
        PASS_LOAD: begin
          pass_state_reg <= PASS_PREPARE;
        end
        PASS_PREPARE: begin
          pass_state_reg <= PASS_ISSUE;
        end
        default: begin
          if (pass_issue && pass_last_one) begin
            pass_state_reg <= PASS_TAKE;
          end
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if ((pass_state_reg == PASS_TAKE) && queue_valid) begin
      pass_half_reg  <= queue_data[QUEUE_W-1];
      pass_entry_reg <= queue_data[`ILL_PWB_PE_W-1:0];
    end
  end

  // Step from one lane-0 column to the next
  wire step_long = q2 && pass_index_reg[0];
  wire [TX_W-1:0] tx_step = !q2 ? col_a_double : pass_index_reg[0] ? col_a_triple_reg : col_a_wide;
  wire [XSTEP_W-1:0] x_step = step_long ? x_step_long_reg : x_step_short_reg;
  wire [STRIDE_STEP_W-1:0] stride_step = step_long ? stride_long_reg : stride_short_reg;
  wire [COLUMN_W-1:0] column_step = !q2 ? 10'd2 : pass_index_reg[0] ? 10'd3 : 10'd1;
  wire [COLUMN_W-1:0] column_next = column_reg + column_step;
  wire [ADDR_W-1:0] stride_wide = {{(ADDR_W - STRIDE_STEP_W) {1'b0}}, stride_step};
  wire [ADDR_W-1:0] lane_stride_wide = {{(ADDR_W - STRIDE_STEP_W) {1'b0}}, lane_stride_reg};

  always @(posedge aclk) begin
    case (pass_state_reg)
      PASS_LOAD: begin
        row_a_reg <= pass_row_a;
        col_a_reg <= pass_col_a;
        tx0_reg   <= pass_entry_reg[`ILL_PWB_PE_TX0];
        seg0_reg  <= out_base + row_bytes;
      end
      PASS_PREPARE: begin
        col_a_triple_reg <= col_a_wide + col_a_double;
        lane_tx_reg <= q2 ? col_a_double : col_a_wide;
        seg1_reg <= seg0_reg + lane_stride_wide;
        x_reg <= x_first;
        column_reg <= {COLUMN_W{1'b0}};
        lane1_reg <= !lane1_limit_reg[COLUMN_W-1];
        pass_index_reg <= {`ILL_PWB_PASS_W{1'b0}};
      end
      default: begin
        if (pass_issue) begin
          tx0_reg <= tx0_reg + tx_step;
          seg0_reg <= seg0_reg + stride_wide;
          seg1_reg <= seg1_reg + stride_wide;
          x_reg <= x_reg + {{(`ILL_PWB_XPOS_W - XSTEP_W) {1'b0}}, x_step};
          column_reg <= column_next;
          lane1_reg <= ($signed(column_next) <= $signed(lane1_limit_reg));
          pass_index_reg <= pass_index_reg + 1'b1;
        end
      end
    endcase
  end

  // Drive the pass and segment outputs
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      pass_valid_reg  <= 1'b0;
      cpass_valid_reg <= 1'b0;
      seg_valid_reg   <= 1'b0;
    end else begin
      if (pass_issue) begin
        pass_valid_reg  <= 1'b1;
        cpass_valid_reg <= 1'b1;
      end else begin
        if (m_pass_ready) begin
          pass_valid_reg <= 1'b0;
        end
        if (m_cpass_ready) begin
          cpass_valid_reg <= 1'b0;
        end
      end
      if (seg_issue) begin
        seg_valid_reg <= 1'b1;
      end else if (m_seg_ready) begin
        seg_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (pass_issue) begin
      pass_data_reg[`ILL_PWB_PD_TX0] <= tx0_reg;
      pass_data_reg[`ILL_PWB_PD_TX1] <= tx0_reg + lane_tx_reg;
      pass_data_reg[`ILL_PWB_PD_ROW_A] <= row_a_reg;
      pass_data_reg[`ILL_PWB_PD_ROW0] <= pass_row0;
      pass_data_reg[`ILL_PWB_PD_ROWS] <= pass_entry_reg[`ILL_PWB_PE_ROWS];
      pass_data_reg[`ILL_PWB_PD_XPOS] <= x_reg;
      pass_data_reg[`ILL_PWB_PD_LANE1] <= lane1_reg;
      pass_data_reg[`ILL_PWB_PD_HALF] <= pass_half_reg;
      pass_data_reg[`ILL_PWB_PD_KLO] <= pass_entry_reg[`ILL_PWB_PE_KLO];
      pass_data_reg[`ILL_PWB_PD_PASS] <= pass_index_reg;
      pass_data_reg[`ILL_PWB_PD_FIRST_ANGLE] <= pass_entry_reg[`ILL_PWB_PE_FIRST_ANGLE];
      pass_data_reg[`ILL_PWB_PD_LAST_ANGLE] <= last_angle;
      pass_data_reg[`ILL_PWB_PD_HALF_LAST] <= pass_last_one;
      pass_data_reg[`ILL_PWB_PD_JOB_LAST] <= job_last;
    end
  end

  always @(posedge aclk) begin
    if (seg_issue) begin
      seg_data_reg[`ILL_PWB_SD_ADDR0] <= seg0_reg;
      seg_data_reg[`ILL_PWB_SD_ADDR1] <= seg1_reg;
      seg_data_reg[`ILL_PWB_SD_LANE1] <= lane1_reg;
      seg_data_reg[`ILL_PWB_SD_ROWS] <= pass_entry_reg[`ILL_PWB_PE_ROWS];
      seg_data_reg[`ILL_PWB_SD_JOB_LAST] <= job_last;
    end
  end

  // Hold the outputs low from the first cycle of reset
  assign s_entry_ready = (fill_state_reg == FILL_TAKE);
  assign m_fill_valid = fill_valid_reg && aresetn;
  assign m_fill_data = fill_data_reg;
  assign half_filled = half_filled_reg & {2{aresetn}};
  assign count_fill = (outstanding_reg != 2'd0) && aresetn;
  assign m_pass_valid = pass_valid_reg && aresetn;
  assign m_pass_data = pass_data_reg;
  assign m_cpass_valid = cpass_valid_reg && aresetn;
  assign m_cpass_data = pass_data_reg;
  assign m_seg_valid = seg_valid_reg && aresetn;
  assign m_seg_data = seg_data_reg;

endmodule
