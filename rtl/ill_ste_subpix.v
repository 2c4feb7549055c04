// Sub-sample interpolator

`include "ill_ste_defs.vh"

module ill_ste_subpix (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire s_peak_valid,
    output wire s_peak_ready,
    input wire [`ILL_PK_W-1:0] s_peak_data,
    output wire m_result_valid,
    input wire m_result_ready,
    output wire [`ILL_KR_W-1:0] m_result_data
);

  localparam NCC_W = `ILL_NCC_W;
  localparam NUM_W = NCC_W + 1;
  localparam DEN_W = NCC_W + 2;
  localparam FRAC_W = `ILL_FRAC_W;
  localparam DIVIDEND_W = NCC_W + FRAC_W + 1;
  localparam DIVISOR_W = DEN_W;
  localparam QUO_W = FRAC_W;
  localparam OFFSET_W = FRAC_W + 1;
  localparam BASE_A_W = `ILL_CENTRE_A_W + 1;
  localparam BASE_L_W = `ILL_CENTRE_L_W + 1;
  localparam DISP_A_W = `ILL_DISP_A_W;
  localparam DISP_L_W = `ILL_DISP_L_W;
  localparam SUM_A_W = BASE_A_W + FRAC_W + 1;
  localparam SUM_L_W = BASE_L_W + FRAC_W + 1;

  // Offsets are clamped to -127 and 128 in 1/256 of a sample
  localparam [QUO_W-1:0] NEGATIVE_LIMIT = 127;
  localparam [QUO_W:0] POSITIVE_LIMIT = 128;

  // Input stage
  reg in_valid_reg;
  reg [`ILL_PK_W-1:0] in_data_reg;

  // Fit stage
  reg fit_valid_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] fit_index_reg;
  reg [NCC_W-1:0] fit_ncc_reg;
  reg fit_zero_reg;
  reg fit_edge_reg;
  reg fit_ax_reg;
  reg fit_lat_reg;
  reg [BASE_A_W-1:0] fit_base_a_reg;
  reg [BASE_L_W-1:0] fit_base_l_reg;
  reg [DEN_W-1:0] fit_den_a_reg;
  reg [NUM_W-1:0] fit_num_a_reg;
  reg [DEN_W-1:0] fit_den_l_reg;
  reg [NUM_W-1:0] fit_num_l_reg;

  // Operand stage
  reg op_valid_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] op_index_reg;
  reg [NCC_W-1:0] op_ncc_reg;
  reg op_zero_reg;
  reg op_edge_reg;
  reg [BASE_A_W-1:0] op_base_a_reg;
  reg [BASE_L_W-1:0] op_base_l_reg;
  reg op_need_a_reg;
  reg op_need_l_reg;
  reg op_negate_a_reg;
  reg op_negate_l_reg;
  reg [DEN_W-2:0] op_den_a_reg;
  reg [NUM_W-2:0] op_num_a_reg;
  reg [DEN_W-2:0] op_den_l_reg;
  reg [NUM_W-2:0] op_num_l_reg;

  // Divide stage
  reg div_valid_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] div_index_reg;
  reg [NCC_W-1:0] div_ncc_reg;
  reg div_zero_reg;
  reg div_edge_reg;
  reg [BASE_A_W-1:0] div_base_a_reg;
  reg [BASE_L_W-1:0] div_base_l_reg;
  reg div_need_a_reg;
  reg div_need_l_reg;
  reg div_negate_a_reg;
  reg div_negate_l_reg;
  reg [DIVIDEND_W-1:0] div_dividend_a_reg;
  reg [DIVISOR_W-1:0] div_divisor_a_reg;
  reg [DIVIDEND_W-1:0] div_dividend_l_reg;
  reg [DIVISOR_W-1:0] div_divisor_l_reg;
  reg div_issued_a_reg;
  reg div_issued_l_reg;
  reg div_done_a_reg;
  reg div_done_l_reg;
  reg [OFFSET_W-1:0] div_offset_a_reg;
  reg [OFFSET_W-1:0] div_offset_l_reg;

  // Output stage
  reg out_valid_reg;
  reg [`ILL_KR_W-1:0] out_data_reg;

  wire divider_a_ready;
  wire divider_a_valid;
  wire [QUO_W-1:0] divider_a_quo;
  wire [DIVISOR_W-1:0] divider_a_rem;
  wire divider_a_sat;
  wire divider_a_zero;
  wire divider_l_ready;
  wire divider_l_valid;
  wire [QUO_W-1:0] divider_l_quo;
  wire [DIVISOR_W-1:0] divider_l_rem;
  wire divider_l_sat;
  wire divider_l_zero;

  // Stage moves
  wire out_free = !out_valid_reg || m_result_ready;
  wire div_complete = div_valid_reg && div_done_a_reg && div_done_l_reg;
  wire div_move = div_complete && out_free;
  wire div_free = !div_valid_reg || div_move;
  wire op_move = op_valid_reg && div_free;
  wire op_free = !op_valid_reg || op_move;
  wire fit_move = fit_valid_reg && op_free;
  wire fit_free = !fit_valid_reg || fit_move;
  wire in_move = in_valid_reg && fit_free;
  wire peak_accept = s_peak_valid && s_peak_ready;

  // Take a peak result
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      in_valid_reg <= 1'b0;
    end else if (peak_accept) begin
      in_valid_reg <= 1'b1;
    end else if (in_move) begin
      in_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (peak_accept) begin
      in_data_reg <= s_peak_data;
    end
  end

  // Form the parabola terms
  wire [NCC_W-1:0] ncc_zero = in_data_reg[`ILL_PK_NCC];
  wire [NCC_W-1:0] ncc_a_minus = in_data_reg[`ILL_PK_AX_MINUS];
  wire [NCC_W-1:0] ncc_a_plus = in_data_reg[`ILL_PK_AX_PLUS];
  wire [NCC_W-1:0] ncc_l_minus = in_data_reg[`ILL_PK_LAT_MINUS];
  wire [NCC_W-1:0] ncc_l_plus = in_data_reg[`ILL_PK_LAT_PLUS];
  wire [`ILL_CENTRE_A_W-1:0] centre_a = in_data_reg[`ILL_PK_CENTRE_A];
  wire [`ILL_CENTRE_L_W-1:0] centre_l = in_data_reg[`ILL_PK_CENTRE_L];
  wire [`ILL_LAG_A_W-1:0] lag_a = in_data_reg[`ILL_PK_LAG_A];
  wire [`ILL_LAG_L_W-1:0] lag_l = in_data_reg[`ILL_PK_LAG_L];

  function [DEN_W-1:0] curvature;
    input [NCC_W-1:0] minus;
    input [NCC_W-1:0] centre;
    input [NCC_W-1:0] plus;
    begin
      curvature = {{2{minus[NCC_W-1]}}, minus} + {{2{plus[NCC_W-1]}}, plus} - {centre[NCC_W-1], centre, 1'b0};
    end
  endfunction

  function [NUM_W-1:0] slope;
    input [NCC_W-1:0] minus;
    input [NCC_W-1:0] plus;
    begin
      slope = {minus[NCC_W-1], minus} - {plus[NCC_W-1], plus};
    end
  endfunction

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      fit_valid_reg <= 1'b0;
    end else if (fit_free) begin
      fit_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge aclk) begin
    if (in_move) begin
      fit_index_reg <= in_data_reg[`ILL_PK_INDEX];
      fit_ncc_reg <= ncc_zero;
      fit_zero_reg <= in_data_reg[`ILL_PK_ZERO];
      fit_edge_reg <= in_data_reg[`ILL_PK_EDGE];
      fit_ax_reg <= in_data_reg[`ILL_PK_FIT_AX];
      fit_lat_reg <= in_data_reg[`ILL_PK_FIT_LAT];
      fit_base_a_reg <= {centre_a[`ILL_CENTRE_A_W-1], centre_a} +
          {{(BASE_A_W - `ILL_LAG_A_W) {lag_a[`ILL_LAG_A_W-1]}}, lag_a};
      fit_base_l_reg <= {centre_l[`ILL_CENTRE_L_W-1], centre_l} +
          {{(BASE_L_W - `ILL_LAG_L_W) {lag_l[`ILL_LAG_L_W-1]}}, lag_l};
      fit_den_a_reg <= curvature(ncc_a_minus, ncc_zero, ncc_a_plus);
      fit_num_a_reg <= slope(ncc_a_minus, ncc_a_plus);
      fit_den_l_reg <= curvature(ncc_l_minus, ncc_zero, ncc_l_plus);
      fit_num_l_reg <= slope(ncc_l_minus, ncc_l_plus);
    end
  end

  // Take magnitudes, leaving offset 0 for a flat or upward fit
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      op_valid_reg <= 1'b0;
    end else if (op_free) begin
      op_valid_reg <= fit_valid_reg;
    end
  end

  // Magnitudes lose the sign bit, because |den| < 2^17 and |num| < 2^16
  wire [DEN_W-2:0] den_a_magnitude = ~fit_den_a_reg[DEN_W-2:0] + 1'b1;
  wire [DEN_W-2:0] den_l_magnitude = ~fit_den_l_reg[DEN_W-2:0] + 1'b1;
  wire [NUM_W-2:0] num_a_magnitude = fit_num_a_reg[NUM_W-1] ? (~fit_num_a_reg[NUM_W-2:0] + 1'b1) : fit_num_a_reg[NUM_W-2:0];
  wire [NUM_W-2:0] num_l_magnitude = fit_num_l_reg[NUM_W-1] ? (~fit_num_l_reg[NUM_W-2:0] + 1'b1) : fit_num_l_reg[NUM_W-2:0];

  always @(posedge aclk) begin
    if (fit_move) begin
      op_index_reg <= fit_index_reg;
      op_ncc_reg <= fit_ncc_reg;
      op_zero_reg <= fit_zero_reg;
      op_edge_reg <= fit_edge_reg;
      op_base_a_reg <= fit_base_a_reg;
      op_base_l_reg <= fit_base_l_reg;
      op_need_a_reg <= fit_ax_reg && fit_den_a_reg[DEN_W-1];
      op_need_l_reg <= fit_lat_reg && fit_den_l_reg[DEN_W-1];
      // A zero slope divides to zero either way, so only the sign is tested.
      op_negate_a_reg <= !fit_num_a_reg[NUM_W-1];
      op_negate_l_reg <= !fit_num_l_reg[NUM_W-1];
      op_den_a_reg <= den_a_magnitude;
      op_num_a_reg <= num_a_magnitude;
      op_den_l_reg <= den_l_magnitude;
      op_num_l_reg <= num_l_magnitude;
    end
  end

  // Clamp and sign an offset
  function [OFFSET_W-1:0] offset;
    input negate;
    input [QUO_W-1:0] quotient;
    begin
      if (negate) begin
        offset = (quotient > NEGATIVE_LIMIT) ? (~{1'b0, NEGATIVE_LIMIT} + 1'b1) : (~{1'b0, quotient} + 1'b1);
      end else begin
        offset = ({1'b0, quotient} > POSITIVE_LIMIT) ? POSITIVE_LIMIT : {1'b0, quotient};
      end
    end
  endfunction

  // Divide (256 |num| + |den|) by 2 |den|, both axes at once
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      div_valid_reg <= 1'b0;
      div_issued_a_reg <= 1'b0;
      div_issued_l_reg <= 1'b0;
      div_done_a_reg <= 1'b0;
      div_done_l_reg <= 1'b0;
    end else if (div_free) begin
      div_valid_reg <= op_valid_reg;
      div_issued_a_reg <= 1'b0;
      div_issued_l_reg <= 1'b0;
      div_done_a_reg <= !op_need_a_reg;
      div_done_l_reg <= !op_need_l_reg;
    end else begin
      if (divider_a_ready && div_need_a_reg && !div_issued_a_reg) begin
        div_issued_a_reg <= 1'b1;
      end
      if (divider_l_ready && div_need_l_reg && !div_issued_l_reg) begin
        div_issued_l_reg <= 1'b1;
      end
      if (divider_a_valid) begin
        div_done_a_reg <= 1'b1;
      end
      if (divider_l_valid) begin
        div_done_l_reg <= 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (op_move) begin
      div_index_reg <= op_index_reg;
      div_ncc_reg <= op_ncc_reg;
      div_zero_reg <= op_zero_reg;
      div_edge_reg <= op_edge_reg;
      div_base_a_reg <= op_base_a_reg;
      div_base_l_reg <= op_base_l_reg;
      div_need_a_reg <= op_need_a_reg;
      div_need_l_reg <= op_need_l_reg;
      div_negate_a_reg <= op_negate_a_reg;
      div_negate_l_reg <= op_negate_l_reg;
      div_dividend_a_reg <= {1'b0, op_num_a_reg, {FRAC_W{1'b0}}} + {{(DIVIDEND_W - DEN_W + 1) {1'b0}}, op_den_a_reg};
      div_divisor_a_reg <= {op_den_a_reg, 1'b0};
      div_dividend_l_reg <= {1'b0, op_num_l_reg, {FRAC_W{1'b0}}} + {{(DIVIDEND_W - DEN_W + 1) {1'b0}}, op_den_l_reg};
      div_divisor_l_reg <= {op_den_l_reg, 1'b0};
    end
    if (op_move) begin
      div_offset_a_reg <= {OFFSET_W{1'b0}};
      div_offset_l_reg <= {OFFSET_W{1'b0}};
    end
    if (divider_a_valid) begin
      div_offset_a_reg <= offset(div_negate_a_reg, divider_a_quo);
    end
    if (divider_l_valid) begin
      div_offset_l_reg <= offset(div_negate_l_reg, divider_l_quo);
    end
  end

  ill_ste_div #(
      .NUM_W(DIVIDEND_W),
      .DEN_W(DIVISOR_W),
      .QUO_W(QUO_W),
      .BITS_PER_CYCLE(1)
  ) u_div_axial (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(div_valid_reg && div_need_a_reg && !div_issued_a_reg),
      .s_ready(divider_a_ready),
      .s_num(div_dividend_a_reg),
      .s_den(div_divisor_a_reg),
      .m_valid(divider_a_valid),
      .m_ready(1'b1),
      .m_quo(divider_a_quo),
      .m_rem(divider_a_rem),
      .m_sat(divider_a_sat),
      .m_zero(divider_a_zero)
  );

  ill_ste_div #(
      .NUM_W(DIVIDEND_W),
      .DEN_W(DIVISOR_W),
      .QUO_W(QUO_W),
      .BITS_PER_CYCLE(1)
  ) u_div_lateral (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(div_valid_reg && div_need_l_reg && !div_issued_l_reg),
      .s_ready(divider_l_ready),
      .s_num(div_dividend_l_reg),
      .s_den(div_divisor_l_reg),
      .m_valid(divider_l_valid),
      .m_ready(1'b1),
      .m_quo(divider_l_quo),
      .m_rem(divider_l_rem),
      .m_sat(divider_l_sat),
      .m_zero(divider_l_zero)
  );

  // A saturated quotient is all ones, which the clamp covers, so the
  // remainder and flags are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_divider = ^{divider_a_rem, divider_a_sat, divider_a_zero, divider_l_rem, divider_l_sat, divider_l_zero};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SUM_A_W-1:0] sum_a = {div_base_a_reg[BASE_A_W-1], div_base_a_reg, {FRAC_W{1'b0}}} +
      {{(SUM_A_W - OFFSET_W) {div_offset_a_reg[OFFSET_W-1]}}, div_offset_a_reg};
  wire [SUM_L_W-1:0] sum_l = {div_base_l_reg[BASE_L_W-1], div_base_l_reg, {FRAC_W{1'b0}}} +
      {{(SUM_L_W - OFFSET_W) {div_offset_l_reg[OFFSET_W-1]}}, div_offset_l_reg};

  // Saturate a displacement to its field
  function [DISP_A_W-1:0] saturate_a;
    input [SUM_A_W-1:0] value;
    begin
      if (!value[SUM_A_W-1] && (value[SUM_A_W-2:DISP_A_W-1] != {(SUM_A_W - DISP_A_W) {1'b0}})) begin
        saturate_a = {1'b0, {(DISP_A_W - 1) {1'b1}}};
      end else if (value[SUM_A_W-1] && (value[SUM_A_W-2:DISP_A_W-1] != {(SUM_A_W - DISP_A_W) {1'b1}})) begin
        saturate_a = {1'b1, {(DISP_A_W - 1) {1'b0}}};
      end else begin
        saturate_a = value[DISP_A_W-1:0];
      end
    end
  endfunction

  function [DISP_L_W-1:0] saturate_l;
    input [SUM_L_W-1:0] value;
    begin
      if (!value[SUM_L_W-1] && (value[SUM_L_W-2:DISP_L_W-1] != {(SUM_L_W - DISP_L_W) {1'b0}})) begin
        saturate_l = {1'b0, {(DISP_L_W - 1) {1'b1}}};
      end else if (value[SUM_L_W-1] && (value[SUM_L_W-2:DISP_L_W-1] != {(SUM_L_W - DISP_L_W) {1'b1}})) begin
        saturate_l = {1'b1, {(DISP_L_W - 1) {1'b0}}};
      end else begin
        saturate_l = value[DISP_L_W-1:0];
      end
    end
  endfunction

  // Form the kernel result
  reg [`ILL_KR_W-1:0] result;

  always @(*) begin
    result = {`ILL_KR_W{1'b0}};
    result[`ILL_KR_INDEX] = div_index_reg;
    result[`ILL_KR_DISP_A] = saturate_a(sum_a);
    result[`ILL_KR_DISP_L] = saturate_l(sum_l);
    result[`ILL_KR_NCC] = div_ncc_reg;
    result[`ILL_KR_ZERO] = div_zero_reg;
    result[`ILL_KR_EDGE] = div_edge_reg;
  end

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= div_complete;
    end
  end

  always @(posedge aclk) begin
    if (div_move) begin
      out_data_reg <= result;
    end
  end

  assign s_peak_ready   = aresetn && !in_valid_reg;
  assign m_result_valid = out_valid_reg;
  assign m_result_data  = out_data_reg;

endmodule
