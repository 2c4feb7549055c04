// Band planner

`include "ill_pwb_defs.vh"

module ill_pwb_seq_plan (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire start,
    input wire emit,

    // Job
    input wire [`ILL_PWB_ANGLE_W-1:0] angle_last,
    input wire [`ILL_PWB_COLUMN_W-1:0] column_last,
    input wire [`ILL_PWB_ROW_W-1:0] row_first,
    input wire [`ILL_PWB_ROW_W-1:0] row_last,
    input wire [`ILL_PWB_ROWS_W-1:0] band_limit,
    input wire [`ILL_PWB_SLOPE_W-1:0] slope,
    input wire [`ILL_PWB_AMIN16_W-1:0] amin16,
    input wire [`ILL_PWB_XPOS_W-1:0] span16,
    input wire [`ILL_PWB_T0_W-1:0] t0,
    input wire [`ILL_PWB_SAMPLES_W-1:0] samples,
    input wire [`ILL_PWB_ANGLE_BUS_W-1:0] angle_fields,

    // Whole plan
    output wire done,
    output wire fail,
    output wire [`ILL_PWB_ROWS_W-1:0] first_rows,
    output wire [`ILL_PWB_BANDS_W-1:0] bands,

    // One entry per band and angle
    output wire m_entry_valid,
    input wire m_entry_ready,
    output wire [`ILL_PWB_PE_W-1:0] m_entry_data
);

  localparam ANGLE_W = `ILL_PWB_ANGLE_W;
  localparam ROW_W = `ILL_PWB_ROW_W;
  localparam ROWS_W = `ILL_PWB_ROWS_W;
  localparam FIELDS_W = `ILL_PWB_ANGLE_FIELDS_W;
  localparam TX_W = `ILL_PWB_TX_W;
  localparam TXR_W = TX_W - `ILL_PWB_TX_FRAC;
  localparam ROW_A_USED_W = 22;
  localparam COL_A_W = `ILL_PWB_COL_A_W;
  localparam ROW_A_LOW_W = ROW_A_USED_W / 2;
  localparam COL_A_LOW_W = COL_A_W / 2;
  localparam ROW_PART_W = ROW_W + ROW_A_LOW_W;
  localparam COL_LOW_W = `ILL_PWB_COLUMN_W + COL_A_LOW_W;
  localparam COL_HIGH_W = `ILL_PWB_COLUMN_W + 1 + COL_A_W - COL_A_LOW_W;
  localparam ORIGIN_SHIFT = `ILL_PWB_TX_FRAC - `ILL_PWB_ORIGIN_FRAC;
  localparam OFFSET_W = 22;
  localparam LOW_W = TXR_W + 1;
  localparam BLOCK_SHIFT = 10;
  localparam BLOCK_W = LOW_W - BLOCK_SHIFT;
  localparam CLIPPED_W = BLOCK_W - 1;
  localparam KLO_SHIFT = 4;
  localparam SAMPLES_W = `ILL_PWB_SAMPLES_W;
  localparam REACH_W = BLOCK_W + KLO_SHIFT;
  localparam MARGIN_W = 29;
  localparam RX64_W = `ILL_PWB_RX64_W;
  localparam COUNT_W = ANGLE_W + 1;

  // Transmit sum: six terms, added in two halves
  localparam TERMS = 6;
  localparam TX_LOW_W = TX_W / 2;
  localparam TX_HIGH_W = TX_W - TX_LOW_W;
  localparam TX_CARRY_W = 3;

  // Half-open limit of the fit: 64 x 511 plus t0
  localparam [MARGIN_W-1:0] HALF_MARGIN = 64 * (`ILL_PWB_HALF_SAMPLES - 1);
  localparam [TX_W-1:0] TX_HALF = 1 << (`ILL_PWB_TX_FRAC - 1);
  localparam [MARGIN_W-1:0] MARGIN_MAX = {1'b0, {(MARGIN_W - 1) {1'b1}}};
  localparam [SAMPLES_W:0] HALF_SAMPLES = `ILL_PWB_HALF_SAMPLES;

  // Slot kinds through the transmit pipeline
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_LOW = 2'd0;
  localparam [KIND_W-1:0] KIND_FIT = 2'd1;
  localparam [KIND_W-1:0] KIND_EMIT = 2'd2;

  // Planner states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_BAND = 4'd1;
  localparam [STATE_W-1:0] STATE_LOW = 4'd2;
  localparam [STATE_W-1:0] STATE_SETUP = 4'd3;
  localparam [STATE_W-1:0] STATE_ISSUE = 4'd4;
  localparam [STATE_W-1:0] STATE_WAIT = 4'd5;
  localparam [STATE_W-1:0] STATE_DECIDE = 4'd6;
  localparam [STATE_W-1:0] STATE_CLOSE = 4'd7;
  localparam [STATE_W-1:0] STATE_EMIT = 4'd8;
  localparam [STATE_W-1:0] STATE_NEXT = 4'd9;
  localparam [STATE_W-1:0] STATE_DONE = 4'd10;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg emit_mode_reg;

  // Band and search
  reg [ROW_W-1:0] row0_reg;
  reg [ROW_W-1:0] row0_before_reg;
  reg [ROWS_W-1:0] rows_left_reg;
  reg [OFFSET_W-1:0] low_offset_reg;
  reg [ROWS_W-1:0] good_reg;
  reg [ROWS_W-1:0] top_reg;
  reg [ROWS_W-1:0] middle_reg;
  reg [ROW_W-1:0] row1_reg;
  reg last_band_reg;
  reg [ANGLE_W-1:0] issue_angle_reg;
  reg [COUNT_W-1:0] fit_left_reg;
  reg emit_busy_reg;
  reg [CLIPPED_W-1:0] block_reg[0:`ILL_PWB_MAX_ANGLES-1];
  reg [`ILL_PWB_MAX_ANGLES-1:0] reaches_end_reg;
  reg short_recording_reg;
  reg [SAMPLES_W:0] end_start_reg;

  // Plan totals
  reg [`ILL_PWB_BANDS_W-1:0] bands_reg;
  reg [ROWS_W-1:0] first_rows_reg;
  reg done_reg;
  reg fail_reg;

  // Transmit pipeline
  reg slot_valid_reg;
  reg [KIND_W-1:0] slot_kind_reg;
  reg [ANGLE_W-1:0] slot_angle_reg;
  reg [ROW_W-1:0] slot_row_reg;
  reg fetch_valid_reg;
  reg [KIND_W-1:0] fetch_kind_reg;
  reg [ANGLE_W-1:0] fetch_angle_reg;
  reg [ROW_W-1:0] fetch_row_reg;
  reg [`ILL_PWB_COLUMN_W-1:0] fetch_column_reg;
  reg [`ILL_PWB_ROW_A_W-1:0] fetch_origin_reg;
  reg [ROW_A_USED_W-1:0] fetch_row_a_reg;
  reg [COL_A_W-1:0] fetch_col_a_reg;
  reg product_valid_reg;
  reg [KIND_W-1:0] product_kind_reg;
  reg [ANGLE_W-1:0] product_angle_reg;
  reg [`ILL_PWB_ROW_A_W-1:0] product_origin_reg;
  reg [ROW_PART_W-1:0] row_low_reg;
  reg [ROW_PART_W-1:0] row_high_reg;
  reg [COL_LOW_W-1:0] col_low_reg;
  reg [COL_HIGH_W-1:0] col_high_reg;
  reg base_valid_reg;
  reg [KIND_W-1:0] base_kind_reg;
  reg [ANGLE_W-1:0] base_angle_reg;
  reg [TX_LOW_W+TX_CARRY_W-1:0] base_low_reg;
  reg [TERMS*TX_HIGH_W-1:0] base_high_reg;
  reg tx_valid_reg;
  reg [KIND_W-1:0] tx_kind_reg;
  reg [ANGLE_W-1:0] tx_angle_reg;
  reg [TX_W-1:0] tx_reg;
  reg low_valid_reg;
  reg [ANGLE_W-1:0] low_angle_reg;
  reg [BLOCK_W-1:0] low_block_reg;
  reg margin_valid_reg;
  reg margin_open_reg;
  reg [MARGIN_W-1:0] margin_reg;
  reg [MARGIN_W-1:0] margin_min_reg;
  reg [MARGIN_W-1:0] t0_margin_reg;

  // Entry out
  reg entry_valid_reg;
  reg [`ILL_PWB_PE_W-1:0] entry_data_reg;

  // Receive term of the candidate's last row
  wire root_ready;
  wire [RX64_W-1:0] rx64;

  wire last_issue = (issue_angle_reg == angle_last);
  wire closing = (state_reg == STATE_CLOSE);
  wire emit_take = (state_reg == STATE_EMIT) && !emit_busy_reg && !entry_valid_reg;
  wire [MARGIN_W-1:0] rx64_margin = {{(MARGIN_W - RX64_W) {1'b0}}, rx64};
  wire fits = ($signed(rx64_margin) < $signed(margin_min_reg));
  // Halving the sum drops its low bit.
  // verilator lint_off UNUSEDSIGNAL
  wire [ROWS_W:0] middle_sum = {1'b0, good_reg} + {1'b0, top_reg} + 1'b1;
  // verilator lint_on UNUSEDSIGNAL
  wire [ROWS_W-1:0] middle = middle_sum[ROWS_W:1];

  // Step the planner
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next = STATE_BAND;
        end
      end
      STATE_BAND: begin
        state_next = STATE_LOW;
      end
      STATE_LOW: begin
        if (last_issue) begin
          state_next = STATE_SETUP;
        end
      end
      STATE_SETUP: begin
        state_next = (good_reg == top_reg) ? STATE_CLOSE : STATE_ISSUE;
      end
      STATE_ISSUE: begin
        if (last_issue) begin
          state_next = STATE_WAIT;
        end
      end
      STATE_WAIT: begin
        if (root_ready && (fit_left_reg == {COUNT_W{1'b0}})) begin
          state_next = STATE_DECIDE;
        end
      end
      STATE_DECIDE: begin
        state_next = STATE_SETUP;
      end
      STATE_CLOSE: begin
        if (good_reg == {ROWS_W{1'b0}}) begin
          state_next = STATE_DONE;
        end else if (emit_mode_reg) begin
          state_next = STATE_EMIT;
        end else begin
          state_next = STATE_NEXT;
        end
      end
      STATE_EMIT: begin
        if (emit_take && last_issue) begin
          state_next = STATE_NEXT;
        end
      end
      STATE_NEXT: begin
        if (!emit_busy_reg) begin
          state_next = last_band_reg ? STATE_DONE : STATE_BAND;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Open a band
  wire [  ROWS_W-1:0] rows_left = row_last - row0_reg + 1'b1;
  wire [  ROWS_W-1:0] band_top = (rows_left < band_limit) ? rows_left : band_limit;
  wire [OFFSET_W-1:0] row0_offset = {{(OFFSET_W - ROW_W - 5) {1'b0}}, row0_reg, 5'd0};
  wire [OFFSET_W-1:0] t0_wide = {{(OFFSET_W - `ILL_PWB_T0_W) {1'b0}}, t0};
  wire [ SAMPLES_W:0] samples_wide = {1'b0, samples};

  always @(posedge aclk) begin
    if (start) begin
      emit_mode_reg <= emit;
    end
  end

  always @(posedge aclk) begin
    if (state_reg == STATE_IDLE) begin
      row0_reg <= row_first;
    end else if ((state_reg == STATE_NEXT) && !emit_busy_reg) begin
      row0_reg <= row0_reg + good_reg;
    end
  end

  always @(posedge aclk) begin
    if (state_reg == STATE_BAND) begin
      rows_left_reg <= rows_left;
      top_reg <= band_top;
      good_reg <= {ROWS_W{1'b0}};
      row0_before_reg <= row0_reg - 1'b1;
      low_offset_reg <= row0_offset - t0_wide;
      t0_margin_reg <= HALF_MARGIN + {{(MARGIN_W - `ILL_PWB_T0_W) {1'b0}}, t0};
      short_recording_reg <= (samples_wide <= HALF_SAMPLES);
      end_start_reg <= samples_wide - HALF_SAMPLES;
    end else if (state_reg == STATE_DECIDE) begin
      if (fits) begin
        good_reg <= middle_reg;
      end else begin
        top_reg <= middle_reg - 1'b1;
      end
    end
  end

  // Pick the candidate halfway up, and its last row
  always @(posedge aclk) begin
    if (state_reg == STATE_SETUP) begin
      middle_reg <= middle;
      row1_reg   <= row0_before_reg + middle;
    end
  end

  always @(posedge aclk) begin
    if (closing) begin
      last_band_reg <= (good_reg == rows_left_reg);
    end
  end

  // Issue one angle a cycle
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      issue_angle_reg <= {ANGLE_W{1'b0}};
    end else if ((state_reg == STATE_LOW) || (state_reg == STATE_ISSUE) || emit_take) begin
      issue_angle_reg <= last_issue ? {ANGLE_W{1'b0}} : issue_angle_reg + 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      slot_valid_reg <= 1'b0;
    end else begin
      slot_valid_reg <= (state_reg == STATE_LOW) || (state_reg == STATE_ISSUE) || emit_take;
    end
  end

  always @(posedge aclk) begin
    slot_angle_reg <= issue_angle_reg;
    if (state_reg == STATE_LOW) begin
      slot_kind_reg <= KIND_LOW;
      slot_row_reg  <= row0_reg;
    end else if (state_reg == STATE_ISSUE) begin
      slot_kind_reg <= KIND_FIT;
      slot_row_reg  <= row1_reg;
    end else begin
      slot_kind_reg <= KIND_EMIT;
      slot_row_reg  <= row0_reg;
    end
  end

  // Fetch the angle's fields. The lowest transmit term of a row is at the
  // column where col_a points down, the highest where it points up.
  wire [FIELDS_W-1:0] slot_fields = angle_fields[FIELDS_W*slot_angle_reg+:FIELDS_W];
  wire [COL_A_W-1:0] slot_col_a = slot_fields[`ILL_PWB_ANGLE_COL_A];
  wire col_a_down = slot_col_a[COL_A_W-1];
  wire at_last_column = (slot_kind_reg == KIND_LOW) ? col_a_down : (slot_kind_reg == KIND_FIT) ? !col_a_down : 1'b0;

  // Row_a is checked to lie in 0 to 2^21 before any band is planned, so its
  // upper bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [`ILL_PWB_ROW_A_W-1:0] slot_row_a = slot_fields[`ILL_PWB_ANGLE_ROW_A];
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= slot_valid_reg;
    end
  end

  always @(posedge aclk) begin
    fetch_kind_reg <= slot_kind_reg;
    fetch_angle_reg <= slot_angle_reg;
    fetch_row_reg <= slot_row_reg;
    fetch_column_reg <= at_last_column ? column_last : {`ILL_PWB_COLUMN_W{1'b0}};
    fetch_origin_reg <= slot_fields[`ILL_PWB_ANGLE_ORIGIN];
    fetch_row_a_reg <= slot_row_a[ROW_A_USED_W-1:0];
    fetch_col_a_reg <= slot_col_a;
  end

  // Multiply the row by row_a and the column by col_a, each in two halves.
  // One full-width product missed the clock.
  wire signed [`ILL_PWB_COLUMN_W:0] column_signed = {1'b0, fetch_column_reg};
  wire signed [COL_A_W-COL_A_LOW_W-1:0] col_a_high = fetch_col_a_reg[COL_A_W-1:COL_A_LOW_W];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= fetch_valid_reg;
    end
  end

  always @(posedge aclk) begin
    product_kind_reg <= fetch_kind_reg;
    product_angle_reg <= fetch_angle_reg;
    product_origin_reg <= fetch_origin_reg;
    row_low_reg <= fetch_row_reg * fetch_row_a_reg[ROW_A_LOW_W-1:0];
    row_high_reg <= fetch_row_reg * fetch_row_a_reg[ROW_A_USED_W-1:ROW_A_LOW_W];
    col_low_reg <= fetch_column_reg * fetch_col_a_reg[COL_A_LOW_W-1:0];
    col_high_reg <= column_signed * col_a_high;
  end

  // Line up the origin, both products and the rounding half
  wire [TX_W-1:0] origin_wide = {
    {(TX_W - `ILL_PWB_ROW_A_W - ORIGIN_SHIFT) {product_origin_reg[`ILL_PWB_ROW_A_W-1]}},
    product_origin_reg,
    {ORIGIN_SHIFT{1'b0}}
  };
  wire [TX_W-1:0] row_low_wide = {{(TX_W - ROW_PART_W) {1'b0}}, row_low_reg};
  wire [TX_W-1:0] row_high_wide = {
    {(TX_W - ROW_PART_W - ROW_A_LOW_W) {1'b0}}, row_high_reg, {ROW_A_LOW_W{1'b0}}
  };
  wire [TX_W-1:0] col_low_wide = {{(TX_W - COL_LOW_W) {1'b0}}, col_low_reg};
  wire [TX_W-1:0] col_high_wide = {
    {(TX_W - COL_HIGH_W - COL_A_LOW_W) {col_high_reg[COL_HIGH_W-1]}},
    col_high_reg,
    {COL_A_LOW_W{1'b0}}
  };
  wire [TX_W-1:0] rounding = (product_kind_reg == KIND_EMIT) ? {TX_W{1'b0}} : TX_HALF;
  wire [TERMS*TX_W-1:0] terms = {
    rounding, col_high_wide, col_low_wide, row_high_wide, row_low_wide, origin_wide
  };

  // Add the low halves of the terms and keep their high halves. The whole
  // sum in one stage missed the clock.
  reg [TX_LOW_W+TX_CARRY_W-1:0] tx_low_sum;
  reg [TERMS*TX_HIGH_W-1:0] tx_high_terms;
  integer term;

  always @(*) begin
    tx_low_sum = {(TX_LOW_W + TX_CARRY_W) {1'b0}};
    for (term = 0; term < TERMS; term = term + 1) begin
      tx_low_sum = tx_low_sum + {{TX_CARRY_W{1'b0}}, terms[term*TX_W+:TX_LOW_W]};
      tx_high_terms[term*TX_HIGH_W+:TX_HIGH_W] = terms[term*TX_W+TX_LOW_W+:TX_HIGH_W];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      base_valid_reg <= 1'b0;
    end else begin
      base_valid_reg <= product_valid_reg;
    end
  end

  always @(posedge aclk) begin
    base_kind_reg  <= product_kind_reg;
    base_angle_reg <= product_angle_reg;
    base_low_reg   <= tx_low_sum;
    base_high_reg  <= tx_high_terms;
  end

  // Add the high halves and the carry of the low half
  reg [TX_HIGH_W-1:0] tx_high_sum;

  always @(*) begin
    tx_high_sum = {{(TX_HIGH_W - TX_CARRY_W) {1'b0}}, base_low_reg[TX_LOW_W+:TX_CARRY_W]};
    for (term = 0; term < TERMS; term = term + 1) begin
      tx_high_sum = tx_high_sum + base_high_reg[term*TX_HIGH_W+:TX_HIGH_W];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      tx_valid_reg <= 1'b0;
    end else begin
      tx_valid_reg <= base_valid_reg;
    end
  end

  always @(posedge aclk) begin
    tx_kind_reg <= base_kind_reg;
    tx_angle_reg <= base_angle_reg;
    tx_reg <= {tx_high_sum, base_low_reg[TX_LOW_W-1:0]};
  end

  // Round to T/64 and use the slot
  wire [TXR_W-1:0] txr = tx_reg[TX_W-1:`ILL_PWB_TX_FRAC];
  wire [LOW_W-1:0] txr_wide = {txr[TXR_W-1], txr};
  wire [LOW_W-1:0] offset_wide = {
    {(LOW_W - OFFSET_W) {low_offset_reg[OFFSET_W-1]}}, low_offset_reg
  };
  // The block of 1024 T/64 is the floor, so the low bits of the sum go.
  // verilator lint_off UNUSEDSIGNAL
  wire [LOW_W-1:0] low_sum = txr_wide + offset_wide;
  // verilator lint_on UNUSEDSIGNAL
  wire [CLIPPED_W-1:0] tx_block = block_reg[tx_angle_reg];
  wire [MARGIN_W-1:0] block_wide = {
    {(MARGIN_W - CLIPPED_W - BLOCK_SHIFT) {1'b0}}, tx_block, {BLOCK_SHIFT{1'b0}}
  };
  wire [MARGIN_W-1:0] txr_margin = {{(MARGIN_W - TXR_W) {txr[TXR_W-1]}}, txr};
  wire [`ILL_PWB_KIDX_W-1:0] tx_klo = {
    {(`ILL_PWB_KIDX_W - CLIPPED_W - KLO_SHIFT) {1'b0}}, tx_block, {KLO_SHIFT{1'b0}}
  };
  wire tx_low = tx_valid_reg && (tx_kind_reg == KIND_LOW);
  wire tx_fit = tx_valid_reg && (tx_kind_reg == KIND_FIT);
  wire tx_emit = tx_valid_reg && (tx_kind_reg == KIND_EMIT);

  // Take the lowest sample of each angle's band in blocks of 1024 T/64
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      low_valid_reg <= 1'b0;
    end else begin
      low_valid_reg <= tx_low;
    end
  end

  always @(posedge aclk) begin
    low_angle_reg <= tx_angle_reg;
    low_block_reg <= low_sum[LOW_W-1:BLOCK_SHIFT];
  end

  // Clip the block at sample 0 and mark the halves that reach sample Ns - 1.
  // Such an angle fits whatever its highest sample, since a tap reads zero
  // past the recording.
  wire low_below = low_block_reg[BLOCK_W-1];
  wire [REACH_W-1:0] low_reach = {low_block_reg, {KLO_SHIFT{1'b0}}};
  wire [REACH_W-1:0] end_start_wide = {
    {(REACH_W - SAMPLES_W - 1) {end_start_reg[SAMPLES_W]}}, end_start_reg
  };
  wire low_reaches_end = short_recording_reg || ($signed(low_reach) >= $signed(end_start_wide));

  always @(posedge aclk) begin
    if (low_valid_reg) begin
      block_reg[low_angle_reg] <= low_below ? {CLIPPED_W{1'b0}} : low_block_reg[CLIPPED_W-1:0];
      reaches_end_reg[low_angle_reg] <= low_reaches_end;
    end
  end

  // Take the smallest margin over the angles whose half ends before the
  // recording does. With klo_c = 16 max(floor(slo / 1024), 0), khi - klo_c
  // <= 511 is 4 rx < 64 klo_c + 64 x 511 + t0 - txr(n1), so one root serves
  // every angle.
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      margin_valid_reg <= 1'b0;
    end else begin
      margin_valid_reg <= tx_fit;
    end
  end

  always @(posedge aclk) begin
    if (tx_fit) begin
      margin_reg <= block_wide + t0_margin_reg - txr_margin;
      margin_open_reg <= reaches_end_reg[tx_angle_reg];
    end
  end

  wire margin_lower = ($signed(margin_reg) < $signed(margin_min_reg));

  always @(posedge aclk) begin
    if (state_reg == STATE_SETUP) begin
      margin_min_reg <= MARGIN_MAX;
    end else if (margin_valid_reg && !margin_open_reg && margin_lower) begin
      margin_min_reg <= margin_reg;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      fit_left_reg <= {COUNT_W{1'b0}};
    end else if (state_reg == STATE_SETUP) begin
      fit_left_reg <= {1'b0, angle_last} + 1'b1;
    end else if (margin_valid_reg) begin
      fit_left_reg <= fit_left_reg - 1'b1;
    end
  end

  // Find the receive term of the candidate's last row
  ill_pwb_seq_receive u_receive (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .round_start((state_reg == STATE_SETUP) && (good_reg != top_reg)),
      .round_end(state_reg == STATE_DECIDE),
      .row1(row1_reg),
      .slope(slope),
      .amin16(amin16),
      .span16(span16),
      .ready(root_ready),
      .rx64(rx64)
  );

  // Hand out the band's entries, one in flight at a time
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      emit_busy_reg   <= 1'b0;
      entry_valid_reg <= 1'b0;
    end else begin
      if (emit_take) begin
        emit_busy_reg <= 1'b1;
      end else if (tx_emit) begin
        emit_busy_reg <= 1'b0;
      end
      if (tx_emit) begin
        entry_valid_reg <= 1'b1;
      end else if (m_entry_ready) begin
        entry_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (tx_emit) begin
      entry_data_reg[`ILL_PWB_PE_TX0] <= tx_reg;
      entry_data_reg[`ILL_PWB_PE_KLO] <= tx_klo;
      entry_data_reg[`ILL_PWB_PE_ANGLE] <= tx_angle_reg;
      entry_data_reg[`ILL_PWB_PE_ROW0] <= row0_reg;
      entry_data_reg[`ILL_PWB_PE_ROWS] <= good_reg;
      entry_data_reg[`ILL_PWB_PE_FIRST_ANGLE] <= (tx_angle_reg == {ANGLE_W{1'b0}});
      entry_data_reg[`ILL_PWB_PE_LAST_ANGLE] <= (tx_angle_reg == angle_last);
      entry_data_reg[`ILL_PWB_PE_LAST_BAND] <= last_band_reg;
    end
  end

  // Count the bands and report the plan
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      done_reg  <= 1'b0;
      fail_reg  <= 1'b0;
      bands_reg <= {`ILL_PWB_BANDS_W{1'b0}};
    end else begin
      done_reg <= (state_reg == STATE_DONE);
      if (start) begin
        fail_reg  <= 1'b0;
        bands_reg <= {`ILL_PWB_BANDS_W{1'b0}};
      end else if (closing && (good_reg == {ROWS_W{1'b0}})) begin
        fail_reg <= 1'b1;
      end else if ((state_reg == STATE_NEXT) && !emit_busy_reg) begin
        bands_reg <= bands_reg + 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if ((state_reg == STATE_NEXT) && !emit_busy_reg && (bands_reg == {`ILL_PWB_BANDS_W{1'b0}})) begin
      first_rows_reg <= good_reg;
    end
  end

  assign done = done_reg;
  assign fail = fail_reg;
  assign first_rows = first_rows_reg;
  assign bands = bands_reg;
  assign m_entry_valid = entry_valid_reg;
  assign m_entry_data = entry_data_reg;

endmodule
