// Tile fetch and fill descriptors

`include "ill_ste_defs.vh"

module ill_ste_seq_fetch #(
    parameter BMODE = 0
) (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire issue_enable,

    // Job and level
    input wire [`ILL_ADDR_W-1:0] frame_a,
    input wire [`ILL_ADDR_W-1:0] frame_b,
    input wire [`ILL_STRIDE_W-1:0] stride,
    input wire [`ILL_SAMPLES_W-1:0] frame_samples,
    input wire [`ILL_DLOG_W-1:0] level_dlog,
    input wire [`ILL_MEAN_W-1:0] mean_window,

    // Closed tiles
    input wire s_tile_valid,
    output wire s_tile_ready,
    input wire [$clog2(`ILL_TILE_MAX_KERNELS+1)-1:0] s_tile_count,
    input wire [`ILL_SAMPLES_W-1:0] s_tile_ref_start,
    input wire [`ILL_PITCH_W-1:0] s_tile_ref_pitch,
    input wire [`ILL_LINES_W-1:0] s_tile_ref_line,
    input wire [`ILL_LINES_W-1:0] s_tile_ref_lines,
    input wire [`ILL_SAMPLES_W-1:0] s_tile_search_start,
    input wire [`ILL_PITCH_W-1:0] s_tile_search_pitch,
    input wire [`ILL_LINES_W-1:0] s_tile_search_line,
    input wire [`ILL_LINES_W-1:0] s_tile_search_lines,

    // Half release
    input wire tile_release,
    input wire tile_release_half,

    // Descriptors
    output wire m_rd_desc_valid,
    input wire m_rd_desc_ready,
    output wire [`ILL_RDD_W-1:0] m_rd_desc_data,
    output wire m_fill_desc_valid,
    input wire m_fill_desc_ready,
    output wire [`ILL_FILL_W-1:0] m_fill_desc_data,

    // Issued tiles
    output wire m_issued_valid,
    input wire m_issued_ready,
    output wire m_issued_half,
    output wire [$clog2(`ILL_TILE_MAX_KERNELS+1)-1:0] m_issued_count,
    output wire [`ILL_SAMPLES_W-1:0] m_issued_ref_start,
    output wire [`ILL_PITCH_W-1:0] m_issued_ref_pitch,
    output wire [`ILL_LINES_W-1:0] m_issued_ref_line,
    output wire [`ILL_SAMPLES_W-1:0] m_issued_search_start,
    output wire [`ILL_PITCH_W-1:0] m_issued_search_pitch,
    output wire [`ILL_LINES_W-1:0] m_issued_search_line
);

  localparam ZU = `ILL_SAMPLES_W;
  localparam XU = `ILL_LINES_W;
  localparam PW = `ILL_PITCH_W;
  localparam COUNT_W = $clog2(`ILL_TILE_MAX_KERNELS + 1);
  localparam SAMPLE_SHIFT = BMODE ? 0 : 1;
  localparam WORD_SHIFT = $clog2(`ILL_WORD_SAMPLES);

  // Full-rate positions, signed, with room for the widest fill
  localparam POS_W = ZU + 5;
  localparam STRIDE_LOW_W = `ILL_STRIDE_W / 2;
  localparam LINE_LOW_W = XU + STRIDE_LOW_W;
  localparam LINE_HIGH_W = XU + `ILL_STRIDE_W - STRIDE_LOW_W;
  localparam ZEROS_W = 10;
  localparam MEM_W = 14;
  localparam BYTES_W = 15;

  // Tile queue
  localparam TILE_DEPTH = 2;
  localparam RECT_W = ZU + PW + XU + XU;
  localparam TILE_W = COUNT_W + 2 * RECT_W;

  // Mean window fields
  localparam MEAN_W = `ILL_MEAN_W;
  localparam MEAN_LOG_W = `ILL_MEAN_LOG_W;
  localparam MEAN_HEAD_W = `ILL_MEAN_HEAD_W;

  // Descriptor arithmetic settles in this many cycles
  localparam CALC_W = 3;
  localparam [CALC_W-1:0] CALC_CYCLES = 3'd5;

  // States
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_REF_CALC = 3'd1;
  localparam [STATE_W-1:0] STATE_REF_SEND = 3'd2;
  localparam [STATE_W-1:0] STATE_SEARCH_CALC = 3'd3;
  localparam [STATE_W-1:0] STATE_SEARCH_SEND = 3'd4;

  reg [STATE_W-1:0] state_reg;
  reg [CALC_W-1:0] calc_count_reg;
  reg [1:0] half_busy_reg;
  reg next_half_reg;
  reg tile_half_reg;
  reg [TILE_W-1:0] tile_reg;

  reg rd_valid_reg;
  reg [`ILL_RDD_W-1:0] rd_data_reg;
  reg fill_valid_reg;
  reg [`ILL_FILL_W-1:0] fill_data_reg;
  reg issued_valid_reg;

  // Queue closed tiles
  wire tile_valid;
  wire tile_pop;
  wire [TILE_W-1:0] tile_head;

  // The planner waits on ready, so the count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(TILE_DEPTH+1)-1:0] tile_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  ill_fifo #(
      .WIDTH(TILE_W),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(s_tile_valid),
      .s_ready(s_tile_ready),
      .s_data({
        s_tile_count,
        s_tile_ref_start,
        s_tile_ref_pitch,
        s_tile_ref_line,
        s_tile_ref_lines,
        s_tile_search_start,
        s_tile_search_pitch,
        s_tile_search_line,
        s_tile_search_lines
      }),
      .m_valid(tile_valid),
      .m_ready(tile_pop),
      .m_data(tile_head),
      .count(tile_count_unused)
  );

  wire [COUNT_W-1:0] tile_count;
  wire [ZU-1:0] ref_start;
  wire [PW-1:0] ref_pitch;
  wire [XU-1:0] ref_line;
  wire [XU-1:0] ref_lines;
  wire [ZU-1:0] search_start;
  wire [PW-1:0] search_pitch;
  wire [XU-1:0] search_line;
  wire [XU-1:0] search_lines;
  assign {tile_count, ref_start, ref_pitch, ref_line, ref_lines, search_start, search_pitch, search_line, search_lines} = tile_reg;

  // Start a tile once its half is free
  assign tile_pop = (state_reg == STATE_IDLE) && tile_valid && !half_busy_reg[next_half_reg] && issue_enable && !issued_valid_reg;
  wire calc_done = (calc_count_reg == CALC_CYCLES);
  wire sent = !rd_valid_reg && !fill_valid_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg <= STATE_IDLE;
      calc_count_reg <= {CALC_W{1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          calc_count_reg <= {CALC_W{1'b0}};
          if (tile_pop) begin
            state_reg <= STATE_REF_CALC;
          end
        end
        STATE_REF_CALC: begin
          if (!calc_done) begin
            calc_count_reg <= calc_count_reg + 1'b1;
          end else if (issue_enable) begin
            state_reg <= STATE_REF_SEND;
          end
        end
        STATE_REF_SEND: begin
          calc_count_reg <= {CALC_W{1'b0}};
          if (sent) begin
            state_reg <= STATE_SEARCH_CALC;
          end
        end
        STATE_SEARCH_CALC: begin
          if (!calc_done) begin
            calc_count_reg <= calc_count_reg + 1'b1;
          end else if (issue_enable) begin
            state_reg <= STATE_SEARCH_SEND;
          end
        end
        default: begin
          if (sent) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if (tile_pop) begin
      tile_reg <= tile_head;
      tile_half_reg <= next_half_reg;
    end
  end

  // Track the halves
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      half_busy_reg <= 2'b00;
      next_half_reg <= 1'b0;
    end else begin
      if (tile_pop) begin
        half_busy_reg[next_half_reg] <= 1'b1;
        next_half_reg <= !next_half_reg;
      end
      if (tile_release) begin
        half_busy_reg[tile_release_half] <= 1'b0;
      end
    end
  end

  // Select the rectangle
  wire searching = (state_reg == STATE_SEARCH_CALC) || (state_reg == STATE_SEARCH_SEND);
  wire [ZU-1:0] rect_start = searching ? search_start : ref_start;
  wire [PW-1:0] rect_pitch = searching ? search_pitch : ref_pitch;
  wire [XU-1:0] rect_line = searching ? search_line : ref_line;
  wire [XU-1:0] rect_lines = searching ? search_lines : ref_lines;
  wire [`ILL_ADDR_W-1:0] rect_base = searching ? frame_b : frame_a;

  // Filter reach and extra samples of the decimator
  reg [POS_W-1:0] reach;
  reg [POS_W-1:0] extra;
  always @(*) begin
    case (level_dlog)
      2'd0: begin
        reach = 19'd0;
        extra = 19'd0;
      end
      2'd1: begin
        reach = 19'd5;
        extra = 19'd9;
      end
      2'd2: begin
        reach = 19'd15;
        extra = 19'd27;
      end
      default: begin
        reach = 19'd35;
        extra = 19'd63;
      end
    endcase
  end

  // Compute the fill in five steps
  reg signed [POS_W-1:0] start_reg;
  reg [POS_W-1:0] span_reg;
  reg [LINE_LOW_W-1:0] line_offset_low_reg;
  reg [LINE_HIGH_W-1:0] line_offset_high_reg;
  reg signed [POS_W-1:0] end_reg;
  reg [POS_W-1:0] first_reg;
  reg [POS_W-1:0] before_reg;
  reg [`ILL_ADDR_W-1:0] row_addr_reg;
  reg signed [POS_W-1:0] end2_reg;
  reg [POS_W-1:0] first2_reg;
  reg [POS_W-1:0] before2_reg;
  reg [POS_W-1:0] mem_end_reg;
  reg [`ILL_ADDR_W-1:0] row_addr2_reg;
  reg [`ILL_ADDR_W-1:0] first_bytes_reg;
  reg [POS_W-1:0] mem_reg;
  reg [POS_W-1:0] after_reg;
  reg [POS_W-1:0] before3_reg;
  reg [`ILL_ADDR_W-1:0] addr_reg;
  reg [POS_W-1:0] mem2_reg;
  reg [POS_W-1:0] after2_reg;
  reg [POS_W-1:0] before4_reg;
  reg [`ILL_ADDR_W-1:0] addr2_reg;
  reg [POS_W-1:0] bytes_reg;

  // Fetched span: the filter's samples, widened in the bmode build
  wire [POS_W-1:0] fetch_first;
  wire [POS_W-1:0] fetch_count;

  // The line offset is formed in two halves of the stride and added with the base
  wire [`ILL_ADDR_W-1:0] line_offset_low = {
    {(`ILL_ADDR_W - LINE_LOW_W) {1'b0}}, line_offset_low_reg
  };
  wire [`ILL_ADDR_W-1:0] line_offset_high = {
    {(`ILL_ADDR_W - LINE_HIGH_W - STRIDE_LOW_W) {1'b0}}, line_offset_high_reg, {STRIDE_LOW_W{1'b0}}
  };
  wire [POS_W-1:0] start_full = {{(POS_W - ZU) {1'b0}}, rect_start} << level_dlog;
  wire [POS_W-1:0] span_words = {{(POS_W - PW) {1'b0}}, rect_pitch} << level_dlog;
  wire [POS_W-1:0] span_full = span_words << WORD_SHIFT;
  wire [POS_W-1:0] samples_full = {{(POS_W - ZU) {1'b0}}, frame_samples};

  always @(posedge aclk) begin
    start_reg <= start_full - reach;
    span_reg <= span_full + extra;
    line_offset_low_reg <= rect_line * stride[STRIDE_LOW_W-1:0];
    line_offset_high_reg <= rect_line * stride[`ILL_STRIDE_W-1:STRIDE_LOW_W];

    end_reg <= start_reg + span_reg;
    first_reg <= (start_reg < 0) ? {POS_W{1'b0}} : start_reg;
    before_reg <= (start_reg < 0) ? -start_reg : {POS_W{1'b0}};
    row_addr_reg <= rect_base + line_offset_low + line_offset_high;

    end2_reg <= end_reg;
    first2_reg <= first_reg;
    before2_reg <= before_reg;
    mem_end_reg <= (end_reg > $signed(samples_full)) ? samples_full : end_reg;
    row_addr2_reg <= row_addr_reg;
    first_bytes_reg <= {{(`ILL_ADDR_W - POS_W) {1'b0}}, fetch_first} << SAMPLE_SHIFT;

    mem_reg <= mem_end_reg - first2_reg;
    after_reg <= end2_reg - mem_end_reg;
    before3_reg <= before2_reg;
    addr_reg <= row_addr2_reg + first_bytes_reg;

    mem2_reg <= mem_reg;
    after2_reg <= after_reg;
    before4_reg <= before3_reg;
    addr2_reg <= addr_reg;
    bytes_reg <= fetch_count << SAMPLE_SHIFT;
  end

  // Widen the fetch by half the mean window on each side, within the frame
  wire [MEAN_LOG_W-1:0] mean_log;
  wire [MEAN_HEAD_W-1:0] mean_head;
  wire [MEM_W-1:0] mean_fetch;

  generate
    if (BMODE) begin : g_mean
      reg [MEAN_LOG_W-1:0] log_reg;
      reg [POS_W-1:0] fetch_first_reg;
      reg [MEAN_HEAD_W-1:0] head_reg;
      reg [POS_W-1:0] fetch_first2_reg;
      reg [POS_W-1:0] fetch_end_reg;
      reg [MEAN_HEAD_W-1:0] head2_reg;
      reg [POS_W-1:0] fetch_count_reg;
      reg [MEAN_HEAD_W-1:0] head3_reg;

      wire [MEAN_HEAD_W-1:0] half = mean_window[MEAN_W-1:1];
      wire signed [POS_W-1:0] half_full = {{(POS_W - MEAN_HEAD_W) {1'b0}}, half};
      wire signed [POS_W-1:0] wide_start = start_reg - half_full;
      wire signed [POS_W-1:0] wide_end = end_reg + half_full;
      wire [MEAN_HEAD_W-1:0] head = half - first_reg[MEAN_HEAD_W-1:0];

      // Encode the window's power of two, legal by the entry check
      always @(posedge aclk) begin
        case (mean_window)
          `ILL_MEAN_W'd16: log_reg <= 4'd4;
          `ILL_MEAN_W'd32: log_reg <= 4'd5;
          `ILL_MEAN_W'd64: log_reg <= 4'd6;
          `ILL_MEAN_W'd128: log_reg <= 4'd7;
          default: log_reg <= 4'd8;
        endcase
      end

      always @(posedge aclk) begin
        fetch_first_reg <= (wide_start < 0) ? {POS_W{1'b0}} : wide_start;

        fetch_first2_reg <= fetch_first_reg;
        fetch_end_reg <= (wide_end > $signed(samples_full)) ? samples_full : wide_end;
        head_reg <= (first_reg < half_full) ? head : {MEAN_HEAD_W{1'b0}};

        fetch_count_reg <= fetch_end_reg - fetch_first2_reg;
        head2_reg <= head_reg;

        head3_reg <= head2_reg;
      end

      assign fetch_first = fetch_first_reg;
      assign fetch_count = fetch_count_reg;
      assign mean_log = log_reg;
      assign mean_head = head3_reg;
      assign mean_fetch = bytes_reg[MEM_W-1:0];

    end else begin : g_plain
      assign fetch_first = first_reg;
      assign fetch_count = mem_reg;
      assign mean_log = {MEAN_LOG_W{1'b0}};
      assign mean_head = {MEAN_HEAD_W{1'b0}};
      assign mean_fetch = {MEM_W{1'b0}};

      // The rf build takes its samples as they are.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_mean = |mean_window;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // The counts fit their fields for every legal job, so the high bits of
  // the working values are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] mem_full = mem2_reg;
  wire [POS_W-1:0] after_full = after2_reg;
  wire [POS_W-1:0] before_full = before4_reg;
  wire [POS_W-1:0] bytes_full = bytes_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Present the read and fill descriptors
  wire load_desc = calc_done && issue_enable && ((state_reg == STATE_REF_CALC) || (state_reg == STATE_SEARCH_CALC));

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      rd_valid_reg   <= 1'b0;
      fill_valid_reg <= 1'b0;
    end else begin
      if (load_desc) begin
        rd_valid_reg <= 1'b1;
      end else if (m_rd_desc_ready) begin
        rd_valid_reg <= 1'b0;
      end
      if (load_desc) begin
        fill_valid_reg <= 1'b1;
      end else if (m_fill_desc_ready) begin
        fill_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (load_desc) begin
      rd_data_reg[`ILL_RDD_ADDR] <= addr2_reg;
      rd_data_reg[`ILL_RDD_STRIDE] <= stride;
      rd_data_reg[`ILL_RDD_BYTES] <= bytes_full[BYTES_W-1:0];
      rd_data_reg[`ILL_RDD_LINES] <= rect_lines;
      fill_data_reg[`ILL_FILL_SEARCH] <= searching;
      fill_data_reg[`ILL_FILL_HALF] <= tile_half_reg;
      fill_data_reg[`ILL_FILL_DLOG] <= level_dlog;
      fill_data_reg[`ILL_FILL_LINES] <= rect_lines;
      fill_data_reg[`ILL_FILL_PITCH] <= rect_pitch;
      fill_data_reg[`ILL_FILL_ZEROS_BEFORE] <= before_full[ZEROS_W-1:0];
      fill_data_reg[`ILL_FILL_MEM_SAMPLES] <= mem_full[MEM_W-1:0];
      fill_data_reg[`ILL_FILL_ZEROS_AFTER] <= after_full[ZEROS_W-1:0];
      fill_data_reg[`ILL_FILL_MEAN_LOG] <= mean_log;
      fill_data_reg[`ILL_FILL_MEAN_HEAD] <= mean_head;
      fill_data_reg[`ILL_FILL_MEAN_FETCH] <= mean_fetch;
    end
  end

  // Hand the tile to the kernel descriptor stage
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      issued_valid_reg <= 1'b0;
    end else if (tile_pop) begin
      issued_valid_reg <= 1'b1;
    end else if (m_issued_ready) begin
      issued_valid_reg <= 1'b0;
    end
  end

  assign m_rd_desc_valid = rd_valid_reg;
  assign m_rd_desc_data = rd_data_reg;
  assign m_fill_desc_valid = fill_valid_reg;
  assign m_fill_desc_data = fill_data_reg;

  assign m_issued_valid = issued_valid_reg;
  assign m_issued_half = tile_half_reg;
  assign m_issued_count = tile_count;
  assign m_issued_ref_start = ref_start;
  assign m_issued_ref_pitch = ref_pitch;
  assign m_issued_ref_line = ref_line;
  assign m_issued_search_start = search_start;
  assign m_issued_search_pitch = search_pitch;
  assign m_issued_search_line = search_line;

endmodule
