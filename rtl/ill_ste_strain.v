// Strain estimator and record formatter

`include "ill_ste_defs.vh"

module ill_ste_strain (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    // The column count is not needed because every column is handled alike.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_SC_W-1:0] strain_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_result_valid,
    output wire s_result_ready,
    // The kernel index is implied by the order of the results.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_KR_W-1:0] s_result_data,
    // verilator lint_on UNUSEDSIGNAL
    output wire m_record_valid,
    input wire m_record_ready,
    output wire [`ILL_REC_W-1:0] m_record_data
);

  // Window buffer
  localparam SLOTS = 32;
  localparam SLOT_W = 5;
  localparam CAPACITY = `ILL_MAX_STRAIN_WIN;
  localparam STORED_W = SLOT_W + 1;
  localparam [STORED_W-1:0] STORED_CAPACITY = CAPACITY;

  // Field widths
  localparam ROW_W = `ILL_GRID_N_W;
  localparam DISP_A_W = `ILL_DISP_A_W;
  localparam DISP_L_W = `ILL_DISP_L_W;
  localparam NCC_W = `ILL_NCC_W;
  localparam STRAIN_W = `ILL_STRAIN_W;
  localparam SCALED_W = DISP_A_W + 3;

  // Running sums over a window of at most 31 kernels, t = 0 to 30
  localparam OFFSET_W = 5;
  localparam COUNT_W = 5;
  localparam SUM_T_W = 9;
  localparam SUM_TT_W = 14;
  localparam SUM_U_W = DISP_A_W + 5;
  localparam SUM_TU_W = DISP_A_W + 9;
  localparam SQUARE_W = 2 * OFFSET_W;
  localparam TERM_TU_W = DISP_A_W + OFFSET_W + 1;

  // Slope arithmetic. n Stt - St^2 is at most 76,880 for 31 kernels at t = 0 to 30.
  localparam PRODUCT_W = SUM_TU_W + COUNT_W + 1;
  localparam TU_LOW_W = SUM_TU_W / 2;
  localparam COUNT_TU_LOW_W = COUNT_W + TU_LOW_W;
  localparam COUNT_TU_HIGH_W = PRODUCT_W - TU_LOW_W;
  localparam DIFF_W = PRODUCT_W + 1;
  localparam MAGNITUDE_W = DIFF_W - 1;
  localparam SPREAD_PRODUCT_W = SUM_TT_W + COUNT_W;
  localparam SPREAD_W = 17;
  localparam STEP_W = `ILL_GRID_STEP_Z_W;
  localparam DEN_W = SPREAD_W + STEP_W;
  localparam DIV_NUM_W = 40;
  localparam DIV_DEN_W = DEN_W + 1;
  localparam NUM_SHIFT = 5;
  localparam [COUNT_W-1:0] MIN_ENTERED = 3;

  // Records waiting for the divider
  localparam SLOPE_DEPTH = 2;
  localparam PENDING_W = 2;
  localparam [PENDING_W-1:0] PENDING_LIMIT = SLOPE_DEPTH;

  // Own record fields, then the division fields and the slope word
  localparam OWN_W = DISP_A_W + DISP_L_W + NCC_W + 2;
  localparam OWN_EDGE = 0;
  localparam OWN_ZERO = 1;
  localparam OWN_NCC = 2;
  localparam OWN_DISP_L = OWN_NCC + NCC_W;
  localparam OWN_DISP_A = OWN_DISP_L + DISP_L_W;
  localparam DIVISION_MASK = OWN_W;
  localparam DIVISION_NEGATIVE = OWN_W + 1;
  localparam DIVISION_W = OWN_W + 2;
  localparam SLOPE_DEN = DIVISION_W;
  localparam SLOPE_NUM = SLOPE_DEN + DIV_DEN_W;
  localparam SLOPE_W = SLOPE_NUM + DIV_NUM_W;

  // Operations on the running sums
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_NONE = 2'd0;
  localparam [OP_W-1:0] OP_ADD = 2'd1;
  localparam [OP_W-1:0] OP_EMIT = 2'd2;
  localparam [OP_W-1:0] OP_SHIFT = 2'd3;

  // Strain limits
  localparam [STRAIN_W-1:0] STRAIN_MAX = {1'b0, {(STRAIN_W - 1) {1'b1}}};
  localparam [STRAIN_W-1:0] STRAIN_MIN = {1'b1, {(STRAIN_W - 1) {1'b0}}};

  // Configuration
  wire [ROW_W-1:0] grid_nz = strain_cfg[`ILL_SC_NZ];
  wire [STEP_W-1:0] step_z = strain_cfg[`ILL_SC_STEP_Z];
  wire [`ILL_DLOG_W-1:0] dlog = strain_cfg[`ILL_SC_DLOG];
  wire [`ILL_STRAIN_WIN_W-1:0] window = strain_cfg[`ILL_SC_WIN];
  wire [NCC_W-1:0] threshold = strain_cfg[`ILL_SC_THRESHOLD];
  wire [ROW_W-1:0] half_before = {{(ROW_W - `ILL_STRAIN_WIN_W) {1'b0}}, (window - 1'b1) >> 1};
  wire [ROW_W-1:0] half_after = {{(ROW_W - `ILL_STRAIN_WIN_W) {1'b0}}, window >> 1};
  wire [ROW_W-1:0] last_row = grid_nz - 1'b1;

  // Window buffer entries
  reg [DISP_A_W-1:0] slot_disp_a_reg[0:SLOTS-1];
  reg [DISP_L_W-1:0] slot_disp_l_reg[0:SLOTS-1];
  reg [NCC_W-1:0] slot_ncc_reg[0:SLOTS-1];
  reg slot_zero_reg[0:SLOTS-1];
  reg slot_edge_reg[0:SLOTS-1];
  reg slot_entered_reg[0:SLOTS-1];

  // Window control
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] row_next;
  reg [ROW_W-1:0] low_reg;
  reg [ROW_W-1:0] low_next;
  reg [ROW_W-1:0] added_reg;
  reg [ROW_W-1:0] added_next;
  reg [SLOT_W-1:0] first_slot_reg;
  reg [SLOT_W-1:0] first_slot_next;
  reg [STORED_W-1:0] stored_reg;
  reg [STORED_W-1:0] stored_next;
  reg shift_pending_reg;
  reg shift_pending_next;
  reg [PENDING_W-1:0] pending_reg;
  reg [PENDING_W-1:0] pending_next;
  reg [OP_W-1:0] op_issue;

  // Operation pipeline
  reg [OP_W-1:0] op1_reg;
  reg [OFFSET_W-1:0] op1_offset_reg;
  reg op1_last_reg;
  reg op1_drop_reg;
  reg [DISP_A_W-1:0] op1_term_disp_a_reg;
  reg op1_term_entered_reg;
  reg [OWN_W-1:0] op1_fields_reg;
  reg op1_own_entered_reg;
  reg [OP_W-1:0] op2_reg;
  reg [OFFSET_W-1:0] op2_offset_reg;
  reg op2_last_reg;
  reg op2_drop_reg;
  reg op2_entered_reg;
  reg [SUM_U_W-1:0] op2_term_u_reg;
  reg [SUM_TT_W-1:0] op2_term_tt_reg;
  reg [SUM_TU_W-1:0] op2_term_tu_reg;
  reg [OWN_W-1:0] op2_fields_reg;
  reg op2_own_entered_reg;

  // Running sums
  reg [COUNT_W-1:0] count_reg;
  reg [SUM_T_W-1:0] sum_t_reg;
  reg [SUM_TT_W-1:0] sum_tt_reg;
  reg [SUM_U_W-1:0] sum_u_reg;
  reg [SUM_TU_W-1:0] sum_tu_reg;

  // Slope pipeline
  reg slope1_valid_reg;
  reg [COUNT_TU_LOW_W-1:0] slope1_count_tu_low_reg;
  reg [COUNT_TU_HIGH_W-1:0] slope1_count_tu_high_reg;
  reg [PRODUCT_W-1:0] slope1_t_u_reg;
  reg [SPREAD_PRODUCT_W-1:0] slope1_count_tt_reg;
  reg [SPREAD_PRODUCT_W-1:0] slope1_t_t_reg;
  reg slope1_mask_reg;
  reg [OWN_W-1:0] slope1_fields_reg;
  reg slope2_valid_reg;
  reg [DIFF_W-1:0] slope2_diff_reg;
  reg [SPREAD_W-1:0] slope2_spread_reg;
  reg slope2_mask_reg;
  reg [OWN_W-1:0] slope2_fields_reg;
  reg slope3_valid_reg;
  reg [MAGNITUDE_W-1:0] slope3_magnitude_reg;
  reg [DEN_W-1:0] slope3_den_reg;
  reg slope3_negative_reg;
  reg slope3_mask_reg;
  reg [OWN_W-1:0] slope3_fields_reg;
  reg slope4_valid_reg;
  reg [SLOPE_W-1:0] slope4_word_reg;

  // Division and record
  reg [DIVISION_W-1:0] division_fields_reg;
  reg [STRAIN_W-1:0] strain;
  reg [`ILL_REC_W-1:0] record;

  wire push = s_result_valid && s_result_ready;

  // Scale the axial displacement to full-rate samples and saturate
  wire [DISP_A_W-1:0] in_disp_a = s_result_data[`ILL_KR_DISP_A];
  wire [SCALED_W-1:0] in_scaled = {{(SCALED_W - DISP_A_W) {in_disp_a[DISP_A_W-1]}}, in_disp_a} << dlog;
  wire in_scaled_fits = (in_scaled[SCALED_W-1:DISP_A_W-1] == {(SCALED_W - DISP_A_W + 1) {1'b0}}) ||
      (in_scaled[SCALED_W-1:DISP_A_W-1] == {(SCALED_W - DISP_A_W + 1) {1'b1}});
  wire [DISP_A_W-1:0] in_record_a = in_scaled_fits ? in_scaled[DISP_A_W-1:0] :
      {in_scaled[SCALED_W-1], {(DISP_A_W - 1) {!in_scaled[SCALED_W-1]}}};
  wire in_entered = ($signed(s_result_data[`ILL_KR_NCC]) >= $signed(threshold));

  // Window bounds of the current row
  wire [ROW_W:0] row_after = {1'b0, row_reg} + {1'b0, half_after};
  wire [ROW_W-1:0] high = (row_after > {1'b0, last_row}) ? last_row : row_after[ROW_W-1:0];
  wire need_add = (added_reg <= high);
  // Distances within a window are below 32, so only their low bits are used.
  // verilator lint_off UNUSEDSIGNAL
  wire [ROW_W-1:0] add_offset = added_reg - low_reg;
  wire [ROW_W-1:0] own_offset = row_reg - low_reg;
  wire [ROW_W-1:0] column_left = grid_nz - low_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire add_stored = ({1'b0, add_offset} < {{(ROW_W + 1 - STORED_W) {1'b0}}, stored_reg});
  wire row_last = (row_reg == last_row);
  wire drop = !row_last && (row_reg >= half_before);

  wire [SLOT_W-1:0] add_slot = first_slot_reg + add_offset[SLOT_W-1:0];
  wire [SLOT_W-1:0] own_slot = first_slot_reg + own_offset[SLOT_W-1:0];
  wire [SLOT_W-1:0] write_slot = first_slot_reg + stored_reg[SLOT_W-1:0];

  wire slope_valid;
  // The pending limit keeps the slope FIFO from filling, so its ready and
  // count are read only by the checker.
  // verilator lint_off UNUSEDSIGNAL
  wire slope_ready;
  wire [PENDING_W-1:0] slope_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [SLOPE_W-1:0] slope_word;
  wire division_accept;
  wire division_valid;
  wire division_ready;
  wire [STRAIN_W-1:0] quotient;
  wire quotient_sat;
  // The rounding is folded into the numerator, and the denominator is nonzero
  // for every kernel that is not masked, so the remainder and zero flag are unused.
  // verilator lint_off UNUSEDSIGNAL
  wire [DIV_DEN_W-1:0] remainder;
  wire quotient_zero;
  // verilator lint_on UNUSEDSIGNAL
  wire record_ready;

  // Store the result
  always @(posedge aclk) begin
    if (push) begin
      slot_disp_a_reg[write_slot] <= in_record_a;
      slot_disp_l_reg[write_slot] <= s_result_data[`ILL_KR_DISP_L];
      slot_ncc_reg[write_slot] <= s_result_data[`ILL_KR_NCC];
      slot_zero_reg[write_slot] <= s_result_data[`ILL_KR_ZERO];
      slot_edge_reg[write_slot] <= s_result_data[`ILL_KR_EDGE];
      slot_entered_reg[write_slot] <= in_entered;
    end
  end

  // Choose the next operation on the sums
  always @(*) begin
    op_issue = OP_NONE;
    if (shift_pending_reg) begin
      op_issue = OP_SHIFT;
    end else if (need_add) begin
      if (add_stored) begin
        op_issue = OP_ADD;
      end
    end else if (pending_reg != PENDING_LIMIT) begin
      op_issue = OP_EMIT;
    end
  end

  // Advance the window
  always @(*) begin
    row_next = row_reg;
    low_next = low_reg;
    added_next = added_reg;
    first_slot_next = first_slot_reg;
    stored_next = stored_reg + {{(STORED_W - 1) {1'b0}}, push};
    shift_pending_next = 1'b0;
    pending_next = pending_reg - {{(PENDING_W - 1) {1'b0}}, division_accept};
    case (op_issue)
      OP_ADD: begin
        added_next = added_reg + 1'b1;
      end
      OP_EMIT: begin
        pending_next = pending_next + 1'b1;
        if (row_last) begin
          row_next = {ROW_W{1'b0}};
          low_next = {ROW_W{1'b0}};
          added_next = {ROW_W{1'b0}};
          first_slot_next = first_slot_reg + column_left[SLOT_W-1:0];
          stored_next = stored_next - column_left[STORED_W-1:0];
        end else begin
          row_next = row_reg + 1'b1;
          if (drop) begin
            low_next = low_reg + 1'b1;
            first_slot_next = first_slot_reg + 1'b1;
            stored_next = stored_next - 1'b1;
            shift_pending_next = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      row_reg <= {ROW_W{1'b0}};
      low_reg <= {ROW_W{1'b0}};
      added_reg <= {ROW_W{1'b0}};
      first_slot_reg <= {SLOT_W{1'b0}};
      stored_reg <= {STORED_W{1'b0}};
      shift_pending_reg <= 1'b0;
      pending_reg <= {PENDING_W{1'b0}};
    end else begin
      row_reg <= row_next;
      low_reg <= low_next;
      added_reg <= added_next;
      first_slot_reg <= first_slot_next;
      stored_reg <= stored_next;
      shift_pending_reg <= shift_pending_next;
      pending_reg <= pending_next;
    end
  end

  // Stage 1: read the window buffer
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      op1_reg <= OP_NONE;
    end else begin
      op1_reg <= op_issue;
    end
  end

  always @(posedge aclk) begin
    op1_offset_reg <= add_offset[OFFSET_W-1:0];
    op1_last_reg   <= row_last;
    op1_drop_reg   <= drop;
    if (op_issue == OP_ADD) begin
      op1_term_disp_a_reg  <= slot_disp_a_reg[add_slot];
      op1_term_entered_reg <= slot_entered_reg[add_slot];
    end else begin
      op1_term_disp_a_reg  <= slot_disp_a_reg[first_slot_reg];
      op1_term_entered_reg <= slot_entered_reg[first_slot_reg];
    end
    op1_fields_reg <= {
      slot_disp_a_reg[own_slot],
      slot_disp_l_reg[own_slot],
      slot_ncc_reg[own_slot],
      slot_zero_reg[own_slot],
      slot_edge_reg[own_slot]
    };
    op1_own_entered_reg <= slot_entered_reg[own_slot];
  end

  // Stage 2: form the terms of one kernel
  wire [SQUARE_W-1:0] term_tt = op1_offset_reg * op1_offset_reg;
  wire signed [TERM_TU_W-1:0] term_tu = $signed(
      {1'b0, op1_offset_reg}
  ) * $signed(
      op1_term_disp_a_reg
  );

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      op2_reg <= OP_NONE;
    end else begin
      op2_reg <= op1_reg;
    end
  end

  always @(posedge aclk) begin
    op2_offset_reg <= op1_offset_reg;
    op2_last_reg <= op1_last_reg;
    op2_drop_reg <= op1_drop_reg;
    op2_entered_reg <= op1_term_entered_reg;
    if (op1_term_entered_reg) begin
      op2_term_u_reg <= {
        {(SUM_U_W - DISP_A_W) {op1_term_disp_a_reg[DISP_A_W-1]}}, op1_term_disp_a_reg
      };
      op2_term_tt_reg <= {{(SUM_TT_W - SQUARE_W) {1'b0}}, term_tt};
      op2_term_tu_reg <= {{(SUM_TU_W - TERM_TU_W) {term_tu[TERM_TU_W-1]}}, term_tu};
    end else begin
      op2_term_u_reg  <= {SUM_U_W{1'b0}};
      op2_term_tt_reg <= {SUM_TT_W{1'b0}};
      op2_term_tu_reg <= {SUM_TU_W{1'b0}};
    end
    op2_fields_reg <= op1_fields_reg;
    op2_own_entered_reg <= op1_own_entered_reg;
  end

  // Stage 3: update the running sums
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      count_reg  <= {COUNT_W{1'b0}};
      sum_t_reg  <= {SUM_T_W{1'b0}};
      sum_tt_reg <= {SUM_TT_W{1'b0}};
      sum_u_reg  <= {SUM_U_W{1'b0}};
      sum_tu_reg <= {SUM_TU_W{1'b0}};
    end else begin
      case (op2_reg)
        OP_ADD: begin
          if (op2_entered_reg) begin
            count_reg <= count_reg + 1'b1;
            sum_t_reg <= sum_t_reg + {{(SUM_T_W - OFFSET_W) {1'b0}}, op2_offset_reg};
          end
          sum_tt_reg <= sum_tt_reg + op2_term_tt_reg;
          sum_u_reg  <= sum_u_reg + op2_term_u_reg;
          sum_tu_reg <= sum_tu_reg + op2_term_tu_reg;
        end
        OP_EMIT: begin
          // Clear after the column's last row. Otherwise drop the row at t = 0,
          // which adds nothing to the sums weighted by t.
          if (op2_last_reg) begin
            count_reg  <= {COUNT_W{1'b0}};
            sum_t_reg  <= {SUM_T_W{1'b0}};
            sum_tt_reg <= {SUM_TT_W{1'b0}};
            sum_u_reg  <= {SUM_U_W{1'b0}};
            sum_tu_reg <= {SUM_TU_W{1'b0}};
          end else if (op2_drop_reg && op2_entered_reg) begin
            count_reg <= count_reg - 1'b1;
            sum_u_reg <= sum_u_reg - op2_term_u_reg;
          end
        end
        // Renumber t from the new first row
        OP_SHIFT: begin
          sum_t_reg <= sum_t_reg - {{(SUM_T_W - COUNT_W) {1'b0}}, count_reg};
          sum_tt_reg <= sum_tt_reg - {{(SUM_TT_W - SUM_T_W - 1) {1'b0}}, sum_t_reg, 1'b0} +
              {{(SUM_TT_W - COUNT_W) {1'b0}}, count_reg};
          sum_tu_reg <= sum_tu_reg - {{(SUM_TU_W - SUM_U_W) {sum_u_reg[SUM_U_W-1]}}, sum_u_reg};
        end
        default: begin
        end
      endcase
    end
  end

  // Slope stage 1: products of the sums
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      slope1_valid_reg <= 1'b0;
    end else begin
      slope1_valid_reg <= (op2_reg == OP_EMIT);
    end
  end

  // Form count * sum_tu in two halves of sum_tu, the upper one signed
  wire signed [COUNT_W:0] count_signed = {1'b0, count_reg};
  wire signed [SUM_TU_W-TU_LOW_W-1:0] sum_tu_high = sum_tu_reg[SUM_TU_W-1:TU_LOW_W];

  always @(posedge aclk) begin
    slope1_count_tu_low_reg <= count_reg * sum_tu_reg[TU_LOW_W-1:0];
    slope1_count_tu_high_reg <= count_signed * sum_tu_high;
    slope1_t_u_reg <= $signed({1'b0, sum_t_reg}) * $signed(sum_u_reg);
    slope1_count_tt_reg <= count_reg * sum_tt_reg;
    slope1_t_t_reg <= sum_t_reg * sum_t_reg;
    slope1_mask_reg <= !op2_own_entered_reg || (count_reg < MIN_ENTERED);
    slope1_fields_reg <= op2_fields_reg;
  end

  // Slope stage 2: differences
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      slope2_valid_reg <= 1'b0;
    end else begin
      slope2_valid_reg <= slope1_valid_reg;
    end
  end

  // The spread fits SPREAD_W bits, so its top bits are always zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [SPREAD_PRODUCT_W-1:0] spread_full = slope1_count_tt_reg - slope1_t_t_reg;
  // verilator lint_on UNUSEDSIGNAL

  // Put the halves of count * sum_tu back together inside the difference
  wire [DIFF_W-1:0] count_tu_high = {
    slope1_count_tu_high_reg[COUNT_TU_HIGH_W-1], slope1_count_tu_high_reg, {TU_LOW_W{1'b0}}
  };
  wire [DIFF_W-1:0] count_tu_low = {{(DIFF_W - COUNT_TU_LOW_W) {1'b0}}, slope1_count_tu_low_reg};

  always @(posedge aclk) begin
    slope2_diff_reg <= count_tu_high + count_tu_low - {slope1_t_u_reg[PRODUCT_W-1], slope1_t_u_reg};
    slope2_spread_reg <= spread_full[SPREAD_W-1:0];
    slope2_mask_reg <= slope1_mask_reg;
    slope2_fields_reg <= slope1_fields_reg;
  end

  // Slope stage 3: denominator and magnitude
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      slope3_valid_reg <= 1'b0;
    end else begin
      slope3_valid_reg <= slope2_valid_reg;
    end
  end

  wire [MAGNITUDE_W-1:0] diff_negated = {MAGNITUDE_W{1'b0}} - slope2_diff_reg[MAGNITUDE_W-1:0];

  always @(posedge aclk) begin
    slope3_den_reg <= slope2_spread_reg * step_z;
    slope3_negative_reg <= slope2_diff_reg[DIFF_W-1];
    slope3_magnitude_reg <= slope2_diff_reg[DIFF_W-1] ? diff_negated :
        slope2_diff_reg[MAGNITUDE_W-1:0];
    slope3_mask_reg <= slope2_mask_reg;
    slope3_fields_reg <= slope2_fields_reg;
  end

  // Slope stage 4: divider operands, 2 |num| + den over 2 den with num = 16 diff
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      slope4_valid_reg <= 1'b0;
    end else begin
      slope4_valid_reg <= slope3_valid_reg;
    end
  end

  always @(posedge aclk) begin
    slope4_word_reg[SLOPE_NUM+:DIV_NUM_W] <= {slope3_magnitude_reg, {NUM_SHIFT{1'b0}}} +
        {{(DIV_NUM_W - DEN_W) {1'b0}}, slope3_den_reg};
    slope4_word_reg[SLOPE_DEN+:DIV_DEN_W] <= {slope3_den_reg, 1'b0};
    slope4_word_reg[DIVISION_NEGATIVE] <= slope3_negative_reg;
    slope4_word_reg[DIVISION_MASK] <= slope3_mask_reg;
    slope4_word_reg[OWN_W-1:0] <= slope3_fields_reg;
  end

  // Hold slopes for the divider
  ill_fifo #(
      .WIDTH(SLOPE_W),
      .DEPTH(SLOPE_DEPTH)
  ) u_slope_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(slope4_valid_reg),
      .s_ready(slope_ready),
      .s_data(slope4_word_reg),
      .m_valid(slope_valid),
      .m_ready(division_ready),
      .m_data(slope_word),
      .count(slope_count)
  );

  // Divide, one kernel at a time
  assign division_accept = slope_valid && division_ready;

  always @(posedge aclk) begin
    if (division_accept) begin
      division_fields_reg <= slope_word[DIVISION_W-1:0];
    end
  end

  ill_ste_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W),
      .QUO_W(STRAIN_W),
      .BITS_PER_CYCLE(1)
  ) u_div (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(slope_valid),
      .s_ready(division_ready),
      .s_num(slope_word[SLOPE_NUM+:DIV_NUM_W]),
      .s_den(slope_word[SLOPE_DEN+:DIV_DEN_W]),
      .m_valid(division_valid),
      .m_ready(record_ready),
      .m_quo(quotient),
      .m_rem(remainder),
      .m_sat(quotient_sat),
      .m_zero(quotient_zero)
  );

  // Apply the sign and saturate
  wire negative = division_fields_reg[DIVISION_NEGATIVE];
  wire masked = division_fields_reg[DIVISION_MASK];

  always @(*) begin
    if (masked) begin
      strain = {STRAIN_W{1'b0}};
    end else if (!negative) begin
      strain = (quotient_sat || (quotient > STRAIN_MAX)) ? STRAIN_MAX : quotient;
    end else begin
      strain = (quotient_sat || (quotient > STRAIN_MIN)) ? STRAIN_MIN : ({STRAIN_W{1'b0}} - quotient);
    end
  end

  // Format the record
  always @(*) begin
    record = {`ILL_REC_W{1'b0}};
    record[`ILL_REC_DISP_A] = division_fields_reg[OWN_DISP_A+:DISP_A_W];
    record[`ILL_REC_DISP_L] = division_fields_reg[OWN_DISP_L+:DISP_L_W];
    record[`ILL_REC_NCC] = division_fields_reg[OWN_NCC+:NCC_W];
    record[`ILL_REC_STRAIN] = strain;
    record[`ILL_REC_FLAG_ZERO] = division_fields_reg[OWN_ZERO];
    record[`ILL_REC_FLAG_EDGE] = division_fields_reg[OWN_EDGE];
    record[`ILL_REC_FLAG_MASKED] = masked;
  end

  ill_skid #(
      .WIDTH(`ILL_REC_W)
  ) u_record_skid (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(division_valid),
      .s_ready(record_ready),
      .s_data(record),
      .m_valid(m_record_valid),
      .m_ready(m_record_ready),
      .m_data(m_record_data)
  );

  assign s_result_ready = (stored_reg < STORED_CAPACITY);

endmodule
