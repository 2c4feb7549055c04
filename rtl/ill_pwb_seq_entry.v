// Descriptor capture and entry rules

`include "ill_pwb_defs.vh"

module ill_pwb_seq_entry (
    input wire aclk,
    input wire aresetn,
    input wire start,

    // Descriptor beats
    input wire beat_take,
    input wire [`ILL_AXI_DATA_W-1:0] beat_data,
    input wire beat_last,

    // Rule result
    output wire checked,
    output wire [`ILL_PWB_CODE_W-1:0] code,

    // Job fields
    output wire [`ILL_PWB_TAG_W-1:0] tag,
    output wire [`ILL_PWB_ANGLE_W-1:0] angle_last,
    output wire q2,
    output wire [`ILL_PWB_SHIFT_W-1:0] shift,
    output wire [`ILL_PWB_ROUND_W-1:0] round,
    output wire [`ILL_ADDR_W-1:0] ch_base,
    output wire [`ILL_PWB_LSTRIDE_W-1:0] line_stride,
    output wire [`ILL_PWB_ASTRIDE_W-1:0] angle_stride,
    output wire [`ILL_PWB_SAMPLES_W-1:0] samples,
    output wire [`ILL_PWB_T0_W-1:0] t0,
    output wire [`ILL_PWB_PITCH_W-1:0] pitch,
    output wire [`ILL_PWB_XPOS_W-1:0] x_first,
    output wire [`ILL_PWB_COLUMN_W-1:0] column_last,
    output wire [`ILL_PWB_PASS_W-1:0] pass_last,
    output wire [`ILL_PWB_ROW_W-1:0] row_first,
    output wire [`ILL_PWB_ROW_W-1:0] row_last,
    output wire [`ILL_PWB_ROWS_W-1:0] band_limit,
    output wire [`ILL_PWB_AMIN16_W-1:0] amin16,
    output wire [`ILL_PWB_SLOPE_W-1:0] slope,
    output wire [`ILL_PWB_XPOS_W-1:0] span16,
    output wire [`ILL_ADDR_W-1:0] out_base,
    output wire [`ILL_PWB_LSTRIDE_W-1:0] out_stride,
    output wire [`ILL_PWB_APOD_W-1:0] apod,
    output wire [`ILL_PWB_ANGLE_BUS_W-1:0] angle_fields
);

  localparam ANGLE_FIELDS_W = `ILL_PWB_ANGLE_FIELDS_W;

  // Descriptor words, as beat and word within the beat
  localparam BEAT_W = 5;
  localparam WORD_W = 32;
  localparam OFFSET_W = 9;
  localparam [OFFSET_W-1:0] OFFSET_FIRST = `ILL_PWB_DESC_TAG;
  localparam [OFFSET_W-1:0] OFFSET_LINE = `ILL_PWB_DESC_CH_LINE_STRIDE;
  localparam [OFFSET_W-1:0] OFFSET_PITCH = `ILL_PWB_DESC_PITCH;
  localparam [OFFSET_W-1:0] OFFSET_APERTURE = `ILL_PWB_DESC_APERTURE;
  localparam [OFFSET_W-1:0] OFFSET_OUT = `ILL_PWB_DESC_OUT_BASE_LO;
  localparam [OFFSET_W-1:0] OFFSET_APOD = `ILL_PWB_DESC_APOD;
  localparam [OFFSET_W-1:0] OFFSET_ANGLE0 = `ILL_PWB_DESC_ANGLE0;
  localparam [BEAT_W-1:0] BEAT_FIRST = OFFSET_FIRST[OFFSET_W-1:4];
  localparam [BEAT_W-1:0] BEAT_LINE = OFFSET_LINE[OFFSET_W-1:4];
  localparam [BEAT_W-1:0] BEAT_PITCH = OFFSET_PITCH[OFFSET_W-1:4];
  localparam [BEAT_W-1:0] BEAT_APERTURE = OFFSET_APERTURE[OFFSET_W-1:4];
  localparam [BEAT_W-1:0] BEAT_OUT = OFFSET_OUT[OFFSET_W-1:4];
  localparam [BEAT_W-1:0] BEAT_APOD = OFFSET_APOD[OFFSET_W-1:4];
  localparam [BEAT_W-1:0] BEAT_APOD_HIGH = BEAT_APOD + 1'b1;
  localparam [BEAT_W-1:0] BEAT_ANGLE0 = OFFSET_ANGLE0[OFFSET_W-1:4];
  localparam TAG_LO = 32 * ((`ILL_PWB_DESC_TAG >> 2) & 3);
  localparam MODE_LO = 32 * ((`ILL_PWB_DESC_MODE >> 2) & 3);
  localparam CH_BASE_LO = 32 * ((`ILL_PWB_DESC_CH_BASE_LO >> 2) & 3);
  localparam CH_BASE_HI = 32 * ((`ILL_PWB_DESC_CH_BASE_HI >> 2) & 3);
  localparam LINE_LO = 32 * ((`ILL_PWB_DESC_CH_LINE_STRIDE >> 2) & 3);
  localparam ANGLE_STRIDE_LO = 32 * ((`ILL_PWB_DESC_CH_ANGLE_STRIDE >> 2) & 3);
  localparam SAMPLES_LO = 32 * ((`ILL_PWB_DESC_SAMPLES >> 2) & 3);
  localparam T0_LO = 32 * ((`ILL_PWB_DESC_T0 >> 2) & 3);
  localparam PITCH_LO = 32 * ((`ILL_PWB_DESC_PITCH >> 2) & 3);
  localparam X_FIRST_LO = 32 * ((`ILL_PWB_DESC_X_FIRST >> 2) & 3);
  localparam COLUMNS_LO = 32 * ((`ILL_PWB_DESC_COLUMNS >> 2) & 3);
  localparam ROWS_LO = 32 * ((`ILL_PWB_DESC_ROWS >> 2) & 3);
  localparam APERTURE_LO = 32 * ((`ILL_PWB_DESC_APERTURE >> 2) & 3);
  localparam OUT_BASE_LO = 32 * ((`ILL_PWB_DESC_OUT_BASE_LO >> 2) & 3);
  localparam OUT_BASE_HI = 32 * ((`ILL_PWB_DESC_OUT_BASE_HI >> 2) & 3);
  localparam OUT_STRIDE_LO = 32 * ((`ILL_PWB_DESC_OUT_STRIDE >> 2) & 3);
  localparam ORIGIN_LO = 8 * `ILL_PWB_DESC_ORIGIN;
  localparam ROW_A_LO = 8 * `ILL_PWB_DESC_ROW_A;
  localparam COL_A_LO = 8 * `ILL_PWB_DESC_COL_A;
  localparam ADDR_HI_W = `ILL_ADDR_W - WORD_W;

  // Arithmetic widths
  localparam ANGLES_W = `ILL_PWB_ANGLES_W;
  localparam COLUMNS_W = `ILL_PWB_COLUMNS_W;
  localparam PASSES_W = `ILL_PWB_PASS_W + 1;
  localparam ROW_END_W = `ILL_PWB_ROW_W + 1;
  localparam COL_SPAN_W = `ILL_PWB_COLUMN_W + `ILL_PWB_PITCH_W;
  localparam XPOS_SUM_W = `ILL_PWB_XPOS_W + 1;
  localparam ANGLE_SPAN_W = `ILL_PWB_ANGLE_W + `ILL_PWB_ASTRIDE_W;
  localparam COLUMN_BYTES_W = `ILL_PWB_COLUMN_W + `ILL_PWB_LSTRIDE_W;
  localparam LINE_SPAN_W = `ILL_PWB_LSTRIDE_W + 7;
  localparam SAMPLE_END_W = `ILL_PWB_SAMPLES_W + 1;
  localparam ROW_BYTES_W = `ILL_PWB_ROWS_W + 1;
  localparam END_W = `ILL_ADDR_W + 1;
  localparam LINE_END_W = LINE_SPAN_W + 1;
  localparam COL_LIMIT_W = `ILL_PWB_PITCH_W + 18;
  localparam AMIN_PRODUCT_W = 2 * `ILL_PWB_PITCH_W;
  localparam SLOPE_NUM_W = 17;
  localparam LIMIT_NUM_W = 14;
  localparam LIMIT_QUOT_CAP = 1024;
  localparam STAGES = 4;

  // Limits at compare widths
  localparam [ANGLES_W-1:0] MAX_ANGLES = `ILL_PWB_MAX_ANGLES;
  localparam [`ILL_PWB_SAMPLES_W-1:0] MIN_SAMPLES = `ILL_PWB_MIN_SAMPLES;
  localparam [`ILL_PWB_SAMPLES_W-1:0] MAX_SAMPLES = `ILL_PWB_MAX_SAMPLES;
  localparam [`ILL_PWB_PITCH_W-1:0] MIN_PITCH = `ILL_PWB_MIN_PITCH16;
  localparam [`ILL_PWB_PITCH_W-1:0] MAX_PITCH = `ILL_PWB_MAX_PITCH16;
  localparam [COLUMNS_W-1:0] MAX_COLUMNS = `ILL_PWB_MAX_COLUMNS;
  localparam [`ILL_PWB_ROWS_W-1:0] MAX_ROWS = `ILL_PWB_MAX_ROWS;
  localparam [ROW_END_W-1:0] ROW_LIMIT = `ILL_PWB_ROW_LIMIT;
  localparam [`ILL_PWB_FNUM_W-1:0] MIN_FNUM = `ILL_PWB_MIN_FNUM16;
  localparam [`ILL_PWB_FNUM_W-1:0] MAX_FNUM = `ILL_PWB_MAX_FNUM16;
  localparam [`ILL_PWB_AMIN_W-1:0] MAX_AMIN = `ILL_PWB_MAX_AMIN;
  localparam [`ILL_PWB_ROW_A_W-1:0] ROW_A_MAX = `ILL_PWB_ROW_A_MAX;
  localparam [SLOPE_NUM_W-1:0] SLOPE_NUM = 65536;
  localparam [LIMIT_NUM_W-1:0] LIMIT_NUM = `ILL_PWB_ACC_DEPTH;
  localparam [`ILL_PWB_ROWS_W-1:0] ROWS_CAP = `ILL_PWB_MAX_ROWS;

  // Captured fields
  reg [BEAT_W-1:0] beat_reg;
  reg [`ILL_PWB_TAG_W-1:0] tag_reg;
  reg [ANGLES_W-1:0] angles_reg;
  reg [`ILL_PWB_ANGLE_W-1:0] angle_last_reg;
  reg q2_reg;
  reg [`ILL_PWB_SHIFT_W-1:0] shift_reg;
  reg [`ILL_PWB_ROUND_W-1:0] round_reg;
  reg [`ILL_ADDR_W-1:0] ch_base_reg;
  reg [`ILL_PWB_LSTRIDE_W-1:0] line_stride_reg;
  reg [`ILL_PWB_ASTRIDE_W-1:0] angle_stride_reg;
  reg [`ILL_PWB_SAMPLES_W-1:0] samples_reg;
  reg [`ILL_PWB_T0_W-1:0] t0_reg;
  reg [`ILL_PWB_PITCH_W-1:0] pitch_reg;
  reg [`ILL_PWB_XPOS_W-1:0] x_first_reg;
  reg [COLUMNS_W-1:0] columns_reg;
  reg [`ILL_PWB_COLUMN_W-1:0] column_last_reg;
  reg [`ILL_PWB_ROW_W-1:0] row_first_reg;
  reg [`ILL_PWB_ROWS_W-1:0] rows_reg;
  reg [ROW_END_W-1:0] row_last_reg;
  reg [`ILL_PWB_FNUM_W-1:0] fnum_reg;
  reg [`ILL_PWB_AMIN_W-1:0] amin_reg;
  reg [`ILL_ADDR_W-1:0] out_base_reg;
  reg [`ILL_PWB_LSTRIDE_W-1:0] out_stride_reg;
  reg [`ILL_PWB_APOD_W-1:0] apod_reg;
  reg [ANGLE_FIELDS_W-1:0] angle_reg[0:`ILL_PWB_MAX_ANGLES-1];
  reg [`ILL_PWB_PASS_W-1:0] passes_reg;

  // Angle rule pipeline
  reg check_valid_reg;
  reg [`ILL_PWB_ANGLE_W-1:0] check_angle_reg;
  reg [`ILL_PWB_ROW_A_W-1:0] check_row_reg;
  reg [`ILL_PWB_COL_A_W-1:0] check_col_reg;
  reg row_a_fail_reg;
  reg col_a_fail_reg;

  // Stage 1: field rules and products
  reg angles_fail_reg;
  reg samples_fail_reg;
  reg align_fail_reg;
  reg pitch_fail_reg;
  reg columns_count_fail_reg;
  reg rows_fail_reg;
  reg aperture_fail_reg;
  reg stride_fail_reg;
  reg [COL_SPAN_W-1:0] column_span_reg;
  reg [`ILL_PWB_XPOS_W-1:0] pitch_span_reg;
  reg [ANGLE_SPAN_W-1:0] angle_span_reg;
  reg [COLUMN_BYTES_W-1:0] column_bytes_reg;
  reg [LINE_SPAN_W-1:0] line_span_reg;
  reg [SAMPLE_END_W-1:0] sample_end_reg;
  reg [ROW_BYTES_W-1:0] row_bytes_reg;
  reg [`ILL_PWB_AMIN16_W-1:0] amin16_reg;

  // Stage 2: column span and partial ends
  reg columns_fail_reg;
  reg [XPOS_SUM_W-1:0] x_last_reg;
  reg [XPOS_SUM_W-1:0] right_span_reg;
  reg [END_W-1:0] ch_part_reg;
  reg [LINE_END_W-1:0] line_end_reg;
  reg [END_W-1:0] out_part_reg;

  // Stage 3: last bytes
  reg ch_beyond_reg;
  reg out_beyond_reg;
  reg [`ILL_PWB_XPOS_W-1:0] span16_reg;

  reg [STAGES-1:0] stage_reg;
  reg waiting_reg;
  reg checked_reg;
  reg [`ILL_PWB_CODE_W-1:0] code_reg;
  reg [`ILL_PWB_ROWS_W-1:0] band_limit_reg;

  wire slope_done;
  wire limit_done;
  // G of a legal F-number is at most 8192, so the top quotient bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOPE_NUM_W-1:0] slope_quotient;
  // verilator lint_on UNUSEDSIGNAL
  wire [LIMIT_NUM_W-1:0] limit_quotient;

  // Beat words. Reserved bits of the descriptor words are ignored.
  // verilator lint_off UNUSEDSIGNAL
  wire [WORD_W-1:0] mode_word = beat_data[MODE_LO+:WORD_W];
  wire [WORD_W-1:0] ch_base_high_word = beat_data[CH_BASE_HI+:WORD_W];
  wire [WORD_W-1:0] line_word = beat_data[LINE_LO+:WORD_W];
  wire [WORD_W-1:0] samples_word = beat_data[SAMPLES_LO+:WORD_W];
  wire [WORD_W-1:0] t0_word = beat_data[T0_LO+:WORD_W];
  wire [WORD_W-1:0] pitch_word = beat_data[PITCH_LO+:WORD_W];
  wire [WORD_W-1:0] x_first_word = beat_data[X_FIRST_LO+:WORD_W];
  wire [WORD_W-1:0] columns_word = beat_data[COLUMNS_LO+:WORD_W];
  wire [WORD_W-1:0] rows_word = beat_data[ROWS_LO+:WORD_W];
  wire [WORD_W-1:0] aperture_word = beat_data[APERTURE_LO+:WORD_W];
  wire [WORD_W-1:0] out_base_high_word = beat_data[OUT_BASE_HI+:WORD_W];
  wire [WORD_W-1:0] out_stride_word = beat_data[OUT_STRIDE_LO+:WORD_W];
  // verilator lint_on UNUSEDSIGNAL
  wire [ANGLES_W-1:0] beat_angles = mode_word[`ILL_PWB_MODE_ANGLES];
  wire [COLUMNS_W-1:0] beat_columns = columns_word[`ILL_PWB_COLUMNS_NX];
  wire [`ILL_PWB_ROW_W-1:0] beat_row_first = rows_word[`ILL_PWB_ROWS_FIRST];
  wire [`ILL_PWB_ROWS_W-1:0] beat_rows = rows_word[`ILL_PWB_ROWS_NZ];
  wire [`ILL_PWB_FNUM_W-1:0] beat_fnum = aperture_word[`ILL_PWB_APERTURE_FNUM];
  wire [`ILL_PWB_ANGLE_W-1:0] beat_angle = beat_reg[`ILL_PWB_ANGLE_W-1:0] - BEAT_ANGLE0[`ILL_PWB_ANGLE_W-1:0];
  wire angle_beat = beat_take && (beat_reg >= BEAT_ANGLE0);
  wire aperture_beat = beat_take && (beat_reg == BEAT_APERTURE);

  // Passes: lane-0 columns, every even one for q = 1 and two of every four for q = 2
  wire [1:0] columns_tail = columns_reg[1:0];
  wire [PASSES_W-1:0] tail_passes = {
    {(PASSES_W - 2) {1'b0}}, (columns_tail[1] ? 2'd2 : columns_tail)
  };
  wire [PASSES_W-1:0] quad_passes = {columns_reg[COLUMNS_W-1:2], 1'b0} + tail_passes;
  wire [PASSES_W-1:0] pair_passes = columns_reg[COLUMNS_W-1:1] + {{(PASSES_W - 1) {1'b0}}, columns_reg[0]};
  wire [PASSES_W-1:0] passes = q2_reg ? quad_passes : pair_passes;

  // Ceiling of log2 of the angle count
  function [`ILL_PWB_ROUND_W-1:0] angle_round;
    input [ANGLES_W-1:0] angles;
    begin
      if (angles > 5'd8) begin
        angle_round = 3'd4;
      end else if (angles > 5'd4) begin
        angle_round = 3'd3;
      end else if (angles > 5'd2) begin
        angle_round = 3'd2;
      end else if (angles > 5'd1) begin
        angle_round = 3'd1;
      end else begin
        angle_round = 3'd0;
      end
    end
  endfunction

  // Count the beats
  always @(posedge aclk) begin
    if (!aresetn || start) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else if (beat_take) begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  // Capture the job words. The tag reads as zero when the read fails before
  // its beat.
  always @(posedge aclk) begin
    if (start) begin
      tag_reg <= {`ILL_PWB_TAG_W{1'b0}};
    end else if (beat_take) begin
      case (beat_reg)
        BEAT_FIRST: begin
          tag_reg <= beat_data[TAG_LO+:WORD_W];
          angles_reg <= beat_angles;
          angle_last_reg <= beat_angles[`ILL_PWB_ANGLE_W-1:0] - 1'b1;
          q2_reg <= mode_word[`ILL_PWB_MODE_Q2];
          shift_reg <= mode_word[`ILL_PWB_MODE_SHIFT];
          round_reg <= angle_round(beat_angles);
          ch_base_reg <= {ch_base_high_word[ADDR_HI_W-1:0], beat_data[CH_BASE_LO+:WORD_W]};
        end
        BEAT_LINE: begin
          line_stride_reg <= line_word[`ILL_PWB_LSTRIDE_W-1:0];
          angle_stride_reg <= beat_data[ANGLE_STRIDE_LO+:`ILL_PWB_ASTRIDE_W];
          samples_reg <= samples_word[`ILL_PWB_SAMPLES_NS];
          t0_reg <= t0_word[`ILL_PWB_T0_VALUE];
        end
        BEAT_PITCH: begin
          pitch_reg <= pitch_word[`ILL_PWB_PITCH_P16];
          x_first_reg <= x_first_word[`ILL_PWB_X_FIRST_X16];
          columns_reg <= beat_columns;
          column_last_reg <= beat_columns[`ILL_PWB_COLUMN_W-1:0] - 1'b1;
          row_first_reg <= beat_row_first;
          rows_reg <= beat_rows;
          row_last_reg <= {1'b0, beat_row_first} + {1'b0, beat_rows} - 1'b1;
        end
        BEAT_APERTURE: begin
          fnum_reg   <= beat_fnum;
          amin_reg   <= aperture_word[`ILL_PWB_APERTURE_AMIN];
          passes_reg <= passes[`ILL_PWB_PASS_W-1:0];
        end
        BEAT_OUT: begin
          out_base_reg   <= {out_base_high_word[ADDR_HI_W-1:0], beat_data[OUT_BASE_LO+:WORD_W]};
          out_stride_reg <= out_stride_word[`ILL_PWB_LSTRIDE_W-1:0];
        end
        BEAT_APOD: begin
          apod_reg[`ILL_AXI_DATA_W-1:0] <= beat_data;
        end
        BEAT_APOD_HIGH: begin
          apod_reg[`ILL_PWB_APOD_W-1:`ILL_AXI_DATA_W] <= beat_data;
        end
        default: begin
        end
      endcase
    end
  end

  // Keep the angle fields
  always @(posedge aclk) begin
    if (angle_beat) begin
      angle_reg[beat_angle][`ILL_PWB_ANGLE_ORIGIN] <= beat_data[ORIGIN_LO+:WORD_W];
      angle_reg[beat_angle][`ILL_PWB_ANGLE_ROW_A]  <= beat_data[ROW_A_LO+:WORD_W];
      angle_reg[beat_angle][`ILL_PWB_ANGLE_COL_A]  <= beat_data[COL_A_LO+:WORD_W];
    end
  end

  // Check row_a and col_a of each angle as it arrives
  wire [COL_LIMIT_W-1:0] col_limit = {pitch_reg, 18'd0} >> q2_reg;
  wire [`ILL_PWB_COL_A_W-1:0] col_abs = check_col_reg[`ILL_PWB_COL_A_W-1] ? -check_col_reg : check_col_reg;
  wire check_active = check_valid_reg && ({1'b0, check_angle_reg} < angles_reg);

  always @(posedge aclk) begin
    if (!aresetn || start) begin
      check_valid_reg <= 1'b0;
      row_a_fail_reg  <= 1'b0;
      col_a_fail_reg  <= 1'b0;
    end else begin
      check_valid_reg <= angle_beat;
      if (check_active && (check_row_reg[`ILL_PWB_ROW_A_W-1] || (check_row_reg > ROW_A_MAX))) begin
        row_a_fail_reg <= 1'b1;
      end
      if (check_active && ({{(`ILL_PWB_COL_A_W - COL_LIMIT_W) {1'b0}}, col_limit} < col_abs)) begin
        col_a_fail_reg <= 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (angle_beat) begin
      check_angle_reg <= beat_angle;
      check_row_reg   <= beat_data[ROW_A_LO+:WORD_W];
      check_col_reg   <= beat_data[COL_A_LO+:WORD_W];
    end
  end

  // Form G and the accumulator's row limit while the beats arrive
  ill_pwb_seq_divide #(
      .NUM_W(SLOPE_NUM_W),
      .DEN_W(`ILL_PWB_FNUM_W)
  ) u_slope (
      .aclk(aclk),
      .aresetn(aresetn),
      .start(aperture_beat),
      .numerator(SLOPE_NUM),
      .denominator(beat_fnum),
      .done(slope_done),
      .quotient(slope_quotient)
  );

  ill_pwb_seq_divide #(
      .NUM_W(LIMIT_NUM_W),
      .DEN_W(PASSES_W)
  ) u_limit (
      .aclk(aclk),
      .aresetn(aresetn),
      .start(aperture_beat),
      .numerator(LIMIT_NUM),
      .denominator(passes),
      .done(limit_done),
      .quotient(limit_quotient)
  );

  // Step the rule stages
  always @(posedge aclk) begin
    if (!aresetn || start) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], beat_take && beat_last};
    end
  end

  // Stage 1: field rules and products
  always @(posedge aclk) begin
    if (stage_reg[0]) begin
      angles_fail_reg <= (angles_reg == {ANGLES_W{1'b0}}) || (angles_reg > MAX_ANGLES);
      samples_fail_reg <= (samples_reg < MIN_SAMPLES) || (samples_reg > MAX_SAMPLES);
      align_fail_reg <= ch_base_reg[0] || line_stride_reg[0] || angle_stride_reg[0] || out_base_reg[0] ||
          out_stride_reg[0];
      pitch_fail_reg <= (pitch_reg < MIN_PITCH) || (pitch_reg > MAX_PITCH) || (q2_reg && pitch_reg[0]);
      columns_count_fail_reg <= (columns_reg == {COLUMNS_W{1'b0}}) || (columns_reg > MAX_COLUMNS);
      rows_fail_reg <= (rows_reg == {`ILL_PWB_ROWS_W{1'b0}}) || (rows_reg > MAX_ROWS) || (row_last_reg >= ROW_LIMIT);
      aperture_fail_reg <= (fnum_reg < MIN_FNUM) || (fnum_reg > MAX_FNUM) ||
          (amin_reg == {`ILL_PWB_AMIN_W{1'b0}}) || (amin_reg > MAX_AMIN);
      stride_fail_reg <= (columns_reg > 9'd1) && ({1'b0, out_stride_reg} < {{(`ILL_PWB_LSTRIDE_W - `ILL_PWB_ROWS_W) {1'b0}}, rows_reg, 1'b0});
      column_span_reg <= column_last_reg * pitch_reg;
      pitch_span_reg <= {pitch_reg, 7'd0} - {7'd0, pitch_reg};
      angle_span_reg <= angle_last_reg * angle_stride_reg;
      column_bytes_reg <= column_last_reg * out_stride_reg;
      line_span_reg <= {line_stride_reg, 7'd0} - {7'd0, line_stride_reg};
      sample_end_reg <= {samples_reg, 1'b0} - 1'b1;
      row_bytes_reg <= {rows_reg, 1'b0} - 1'b1;
    end
  end

  // Multiply a_min by the pitch for the configuration. Legal fields give at
  // most 64 x 64, so the top bit is never set.
  // verilator lint_off UNUSEDSIGNAL
  wire [AMIN_PRODUCT_W-1:0] amin_product = amin_reg * pitch_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge aclk) begin
    if (stage_reg[0]) begin
      amin16_reg <= amin_product[`ILL_PWB_AMIN16_W-1:0];
    end
  end

  // Stage 2: column span and partial ends
  wire [XPOS_SUM_W-1:0] column_offset = column_span_reg >> q2_reg;
  wire [XPOS_SUM_W-1:0] x_last = {1'b0, x_first_reg} + column_offset;

  always @(posedge aclk) begin
    if (stage_reg[1]) begin
      columns_fail_reg <= columns_count_fail_reg || (x_last > {1'b0, pitch_span_reg});
      x_last_reg <= x_last;
      right_span_reg <= {1'b0, pitch_span_reg} - {1'b0, x_first_reg};
      ch_part_reg <= {1'b0, ch_base_reg} + {{(END_W - ANGLE_SPAN_W) {1'b0}}, angle_span_reg};
      line_end_reg <= {1'b0, line_span_reg} + {{(LINE_END_W - SAMPLE_END_W) {1'b0}}, sample_end_reg};
      out_part_reg <= {1'b0, out_base_reg} + {{(END_W - COLUMN_BYTES_W) {1'b0}}, column_bytes_reg};
    end
  end

  // Stage 3: last bytes and the widest lateral offset. Only the carry out of
  // each end is a rule.
  // verilator lint_off UNUSEDSIGNAL
  wire [END_W-1:0] ch_end = ch_part_reg + {{(END_W - LINE_END_W) {1'b0}}, line_end_reg};
  wire [END_W-1:0] out_end = out_part_reg + {{(END_W - ROW_BYTES_W) {1'b0}}, row_bytes_reg};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge aclk) begin
    if (stage_reg[2]) begin
      ch_beyond_reg <= ch_end[`ILL_ADDR_W];
      out_beyond_reg <= out_end[`ILL_ADDR_W];
      span16_reg <= (x_last_reg > right_span_reg) ? x_last_reg[`ILL_PWB_XPOS_W-1:0] :
          right_span_reg[`ILL_PWB_XPOS_W-1:0];
    end
  end

  // Stage 4: report the first failing rule
  reg [`ILL_PWB_CODE_W-1:0] code_next;
  wire address_fail = ch_beyond_reg || out_beyond_reg;

  always @(*) begin
    if (angles_fail_reg) begin
      code_next = `ILL_PWB_CODE_ANGLES;
    end else if (samples_fail_reg) begin
      code_next = `ILL_PWB_CODE_SAMPLES;
    end else if (align_fail_reg) begin
      code_next = `ILL_PWB_CODE_ALIGN;
    end else if (pitch_fail_reg) begin
      code_next = `ILL_PWB_CODE_PITCH;
    end else if (columns_fail_reg) begin
      code_next = `ILL_PWB_CODE_COLUMNS;
    end else if (rows_fail_reg) begin
      code_next = `ILL_PWB_CODE_ROWS;
    end else if (aperture_fail_reg) begin
      code_next = `ILL_PWB_CODE_APERTURE;
    end else if (stride_fail_reg) begin
      code_next = `ILL_PWB_CODE_OUT_STRIDE;
    end else if (address_fail) begin
      code_next = `ILL_PWB_CODE_ADDRESS;
    end else if (row_a_fail_reg) begin
      code_next = `ILL_PWB_CODE_ROW_A;
    end else if (col_a_fail_reg) begin
      code_next = `ILL_PWB_CODE_COL_A;
    end else begin
      code_next = `ILL_PWB_CODE_DONE;
    end
  end

  always @(posedge aclk) begin
    if (stage_reg[3]) begin
      code_reg <= code_next;
    end
  end

  // Wait for both quotients, which are normally ready long before the rules
  wire quotients_done = slope_done && limit_done;

  always @(posedge aclk) begin
    if (!aresetn || start) begin
      waiting_reg <= 1'b0;
      checked_reg <= 1'b0;
    end else begin
      checked_reg <= 1'b0;
      if (stage_reg[3]) begin
        waiting_reg <= 1'b1;
      end else if (waiting_reg && quotients_done) begin
        waiting_reg <= 1'b0;
        checked_reg <= 1'b1;
      end
    end
  end

  // Limit the band to 4 floor(8192 / P) rows, which is above a job's 4096
  // rows for eight passes or fewer
  always @(posedge aclk) begin
    if (waiting_reg && quotients_done) begin
      band_limit_reg <= (limit_quotient >= LIMIT_QUOT_CAP) ? ROWS_CAP : {limit_quotient[`ILL_PWB_ROWS_W-3:0], 2'b00};
    end
  end

  // Pack the angle fields
  genvar angle;
  generate
    for (angle = 0; angle < `ILL_PWB_MAX_ANGLES; angle = angle + 1) begin : g_angle
      assign angle_fields[ANGLE_FIELDS_W*angle+:ANGLE_FIELDS_W] = angle_reg[angle];
    end
  endgenerate

  assign checked = checked_reg;
  assign code = code_reg;
  assign tag = tag_reg;
  assign angle_last = angle_last_reg;
  assign q2 = q2_reg;
  assign shift = shift_reg;
  assign round = round_reg;
  assign ch_base = ch_base_reg;
  assign line_stride = line_stride_reg;
  assign angle_stride = angle_stride_reg;
  assign samples = samples_reg;
  assign t0 = t0_reg;
  assign pitch = pitch_reg;
  assign x_first = x_first_reg;
  assign column_last = column_last_reg;
  assign pass_last = passes_reg - 1'b1;
  assign row_first = row_first_reg;
  assign row_last = row_last_reg[`ILL_PWB_ROW_W-1:0];
  assign band_limit = band_limit_reg;
  assign amin16 = amin16_reg;
  assign slope = slope_quotient[`ILL_PWB_SLOPE_W-1:0];
  assign span16 = span16_reg;
  assign out_base = out_base_reg;
  assign out_stride = out_stride_reg;
  assign apod = apod_reg;

endmodule
