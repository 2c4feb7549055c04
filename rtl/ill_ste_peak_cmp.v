// Peak score comparator

`include "ill_ste_defs.vh"

module ill_ste_peak_cmp #(
    parameter MANT_W = 32,
    parameter EXP_Q_W = 7,
    parameter EXP_E_W = 6,
    parameter CLASS_W = 2,
    parameter PAYLOAD_W = 96,
    parameter TAG_W = 8,
    parameter CAND_W = 1 + 1 + CLASS_W + `ILL_LAG_A_W + `ILL_LAG_L_W + 2 * MANT_W + EXP_Q_W + EXP_E_W + PAYLOAD_W
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire advance,
    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [CAND_W-1:0] x_cand,
    input wire [CAND_W-1:0] y_cand,
    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire out_near,
    output wire [PAYLOAD_W-1:0] out_x_payload,
    output wire [PAYLOAD_W-1:0] out_y_payload,
    input wire resolve,
    input wire resolve_x_greater,
    input wire resolve_equal,
    output wire [CAND_W-1:0] w_cand
);

  // Candidate fields
  localparam CAND_EXP_E = PAYLOAD_W;
  localparam CAND_MANT_E = CAND_EXP_E + EXP_E_W;
  localparam CAND_EXP_Q = CAND_MANT_E + MANT_W;
  localparam CAND_MANT_Q = CAND_EXP_Q + EXP_Q_W;
  localparam CAND_LAG_L = CAND_MANT_Q + MANT_W;
  localparam CAND_LAG_A = CAND_LAG_L + `ILL_LAG_L_W;
  localparam CAND_CLASS = CAND_LAG_A + `ILL_LAG_A_W;
  localparam CAND_LEGAL = CAND_CLASS + CLASS_W;
  localparam CAND_INEXACT = CAND_LEGAL + 1;

  // Score classes, ranked negative, zero, positive
  localparam [CLASS_W-1:0] CLASS_ZERO = 2'd0;
  localparam [CLASS_W-1:0] CLASS_POSITIVE = 2'd1;
  localparam [CLASS_W-1:0] CLASS_NEGATIVE = 2'd2;

  localparam HALF_W = MANT_W / 2;
  localparam BYTE_W = 8;
  localparam BYTES = MANT_W / BYTE_W;
  localparam PARTS = 2 * BYTES;
  localparam PART_W = HALF_W + BYTE_W;
  localparam SHIFTED_W = PART_W + 2;
  localparam ROWS = 2 * PARTS + 1;
  localparam PRODUCT_W = 2 * MANT_W;
  localparam DIFF_W = EXP_Q_W + 3;
  localparam SUM_W = PRODUCT_W + 4;

  // Truncated mantissas keep each side within 2^-(MANT_W-4) of its exact
  // value, so a difference below 2^(MANT_W+6) of the aligned products may be
  // either way and goes to the exact comparison.
  localparam NEAR_BIT = MANT_W + 6;
  localparam [DIFF_W-1:0] DIFF_ALIGN_MAX = 2;

  wire x_legal = x_cand[CAND_LEGAL];
  wire y_legal = y_cand[CAND_LEGAL];
  wire [CLASS_W-1:0] x_class = x_cand[CAND_CLASS+:CLASS_W];
  wire [CLASS_W-1:0] y_class = y_cand[CAND_CLASS+:CLASS_W];
  wire [`ILL_LAG_A_W-1:0] x_lag_a = x_cand[CAND_LAG_A+:`ILL_LAG_A_W];
  wire [`ILL_LAG_A_W-1:0] y_lag_a = y_cand[CAND_LAG_A+:`ILL_LAG_A_W];
  wire [`ILL_LAG_L_W-1:0] x_lag_l = x_cand[CAND_LAG_L+:`ILL_LAG_L_W];
  wire [`ILL_LAG_L_W-1:0] y_lag_l = y_cand[CAND_LAG_L+:`ILL_LAG_L_W];
  wire [MANT_W-1:0] x_mant_q = x_cand[CAND_MANT_Q+:MANT_W];
  wire [MANT_W-1:0] y_mant_q = y_cand[CAND_MANT_Q+:MANT_W];
  wire [MANT_W-1:0] x_mant_e = x_cand[CAND_MANT_E+:MANT_W];
  wire [MANT_W-1:0] y_mant_e = y_cand[CAND_MANT_E+:MANT_W];
  wire [EXP_Q_W-1:0] x_exp_q = x_cand[CAND_EXP_Q+:EXP_Q_W];
  wire [EXP_Q_W-1:0] y_exp_q = y_cand[CAND_EXP_Q+:EXP_Q_W];
  wire [EXP_E_W-1:0] x_exp_e = x_cand[CAND_EXP_E+:EXP_E_W];
  wire [EXP_E_W-1:0] y_exp_e = y_cand[CAND_EXP_E+:EXP_E_W];
  wire [PAYLOAD_W-1:0] x_payload = x_cand[PAYLOAD_W-1:0];
  wire [PAYLOAD_W-1:0] y_payload = y_cand[PAYLOAD_W-1:0];

  // Partial product stage
  reg p_valid_reg;
  reg [TAG_W-1:0] p_tag_reg;
  reg [CAND_W-1:0] p_x_reg;
  reg [CAND_W-1:0] p_y_reg;
  reg [PARTS*SHIFTED_W-1:0] p_parts_x_reg;
  reg [PARTS*SHIFTED_W-1:0] p_parts_y_reg;
  reg p_diff_negative_reg;
  reg p_diff_far_reg;
  reg p_decided_reg;
  reg p_decided_y_wins_reg;
  reg p_exact_reg;
  reg p_negative_reg;
  reg p_y_first_reg;

  // Carry-save stage
  reg c_valid_reg;
  reg [TAG_W-1:0] c_tag_reg;
  reg [CAND_W-1:0] c_x_reg;
  reg [CAND_W-1:0] c_y_reg;
  reg [SUM_W-1:0] c_sum_reg;
  reg [SUM_W-1:0] c_carry_reg;
  reg c_decided_reg;
  reg c_decided_y_wins_reg;
  reg c_diff_far_reg;
  reg c_diff_negative_reg;
  reg c_exact_reg;
  reg c_negative_reg;
  reg c_y_first_reg;

  // Decision stage
  reg s_valid_reg;
  reg [TAG_W-1:0] s_tag_reg;
  reg [CAND_W-1:0] s_x_reg;
  reg [CAND_W-1:0] s_y_reg;
  reg s_near_reg;
  reg [CAND_W-1:0] s_w_reg;
  reg s_negative_reg;
  reg s_y_first_reg;

  reg [1:0] x_rank;
  reg [1:0] y_rank;
  reg decided;
  reg decided_y_wins;
  reg y_first;
  wire [DIFF_W-1:0] exp_sum_x = {3'b000, x_exp_q} + {4'b0000, y_exp_e};
  wire [DIFF_W-1:0] exp_sum_y = {3'b000, y_exp_q} + {4'b0000, x_exp_e};
  wire [DIFF_W-1:0] diff = exp_sum_x - exp_sum_y;
  wire diff_negative = diff[DIFF_W-1];
  wire [DIFF_W-1:0] diff_magnitude = diff_negative ? (~diff + 1'b1) : diff;

  // Align the larger product, the one with the larger exponent
  wire [1:0] shift_x = diff_negative ? 2'd0 : diff_magnitude[1:0];
  wire [1:0] shift_y = diff_negative ? diff_magnitude[1:0] : 2'd0;

  // Rank the classes
  function [1:0] class_rank;
    input [CLASS_W-1:0] score_class;
    begin
      case (score_class)
        CLASS_NEGATIVE: class_rank = 2'd0;
        CLASS_POSITIVE: class_rank = 2'd2;
        default: class_rank = 2'd1;
      endcase
    end
  endfunction

  // Split a mantissa product into half by byte partial products, each
  // shifted by the product's alignment
  function [PARTS*SHIFTED_W-1:0] partial_products;
    input [MANT_W-1:0] a;
    input [MANT_W-1:0] b;
    input [1:0] shift;
    reg [PART_W-1:0] part;
    integer i;
    integer j;
    begin
      for (i = 0; i < 2; i = i + 1) begin
        for (j = 0; j < BYTES; j = j + 1) begin
          part = a[i*HALF_W+:HALF_W] * b[j*BYTE_W+:BYTE_W];
          partial_products[(i*BYTES+j)*SHIFTED_W+:SHIFTED_W] = {2'b00, part} << shift;
        end
      end
    end
  endfunction

  // Place both sides' partial products at their weights, the second side
  // negated. Its inverted rows need one added per row, which the last row
  // carries.
  function [ROWS*SUM_W-1:0] difference_rows;
    input [PARTS*SHIFTED_W-1:0] x_parts;
    input [PARTS*SHIFTED_W-1:0] y_parts;
    integer i;
    integer j;
    integer k;
    begin
      for (i = 0; i < 2; i = i + 1) begin
        for (j = 0; j < BYTES; j = j + 1) begin
          k = i * BYTES + j;
          difference_rows[k*SUM_W+:SUM_W] =
              {{(SUM_W - SHIFTED_W) {1'b0}}, x_parts[k*SHIFTED_W+:SHIFTED_W]} << (i * HALF_W + j * BYTE_W);
          difference_rows[(PARTS+k)*SUM_W+:SUM_W] =
              ~({{(SUM_W - SHIFTED_W) {1'b0}}, y_parts[k*SHIFTED_W+:SHIFTED_W]} << (i * HALF_W + j * BYTE_W));
        end
      end
      difference_rows[2*PARTS*SUM_W+:SUM_W] = PARTS;
    end
  endfunction

  // Decide by legality, class and equal operands
  always @(*) begin
    x_rank = class_rank(x_class);
    y_rank = class_rank(y_class);
    y_first = ($signed(y_lag_a) < $signed(x_lag_a)) ||
        (($signed(y_lag_a) == $signed(x_lag_a)) && ($signed(y_lag_l) < $signed(x_lag_l)));
    decided = 1'b1;
    decided_y_wins = 1'b0;
    if (!x_legal || !y_legal) begin
      decided_y_wins = y_legal;
    end else if (x_rank != y_rank) begin
      decided_y_wins = (y_rank > x_rank);
    end else if ((x_class == CLASS_ZERO) || (x_payload == y_payload)) begin
      // Equal payloads carry equal C and E, so they tie.
      decided_y_wins = y_first;
    end else begin
      decided = 1'b0;
    end
  end

  // Form the partial products
  always @(posedge clk) begin
    if (advance) begin
      p_tag_reg <= in_tag;
      p_x_reg <= x_cand;
      p_y_reg <= y_cand;
      p_parts_x_reg <= partial_products(x_mant_q, y_mant_e, shift_x);
      p_parts_y_reg <= partial_products(y_mant_q, x_mant_e, shift_y);
      p_diff_negative_reg <= diff_negative;
      p_diff_far_reg <= (diff_magnitude > DIFF_ALIGN_MAX);
      p_decided_reg <= decided;
      p_decided_y_wins_reg <= decided_y_wins;
      p_exact_reg <= !x_cand[CAND_INEXACT] && !y_cand[CAND_INEXACT];
      p_negative_reg <= (x_class == CLASS_NEGATIVE);
      p_y_first_reg <= y_first;
    end
  end

  // Subtract the aligned products in carry-save form
  wire [2*SUM_W-1:0] save_all;

  ill_ste_csa_reduce #(
      .ROWS (ROWS),
      .WIDTH(SUM_W)
  ) u_difference_reduce (
      .rows(difference_rows(p_parts_x_reg, p_parts_y_reg)),
      .reduced(save_all)
  );

  always @(posedge clk) begin
    if (advance) begin
      c_tag_reg <= p_tag_reg;
      c_x_reg <= p_x_reg;
      c_y_reg <= p_y_reg;
      c_sum_reg <= save_all[0+:SUM_W];
      c_carry_reg <= save_all[SUM_W+:SUM_W];
      c_decided_reg <= p_decided_reg;
      c_decided_y_wins_reg <= p_decided_y_wins_reg;
      c_diff_far_reg <= p_diff_far_reg;
      c_diff_negative_reg <= p_diff_negative_reg;
      c_exact_reg <= p_exact_reg;
      c_negative_reg <= p_negative_reg;
      c_y_first_reg <= p_y_first_reg;
    end
  end

  reg magnitude_decided;
  reg magnitude_y_greater;
  reg magnitude_equal;
  reg y_wins_next;

  // Add the two rows
  wire [SUM_W-1:0] difference = c_sum_reg + c_carry_reg;
  wire difference_negative = difference[SUM_W-1];

  // Test the rows for a zero sum without their carries. The sum is zero
  // exactly when each bit of sum ^ carry equals the OR of both rows one bit
  // lower, which keeps the equality off the adder's carry chain.
  wire difference_zero = ((c_sum_reg ^ c_carry_reg) == {c_sum_reg[SUM_W-2:0] | c_carry_reg[SUM_W-2:0], 1'b0});

  // Test the margin. Products of exact operands are exact, so their
  // difference decides even when it is small.
  always @(*) begin
    magnitude_equal = 1'b0;
    if (c_diff_far_reg) begin
      magnitude_decided   = 1'b1;
      magnitude_y_greater = c_diff_negative_reg;
    end else if (c_exact_reg) begin
      magnitude_decided   = 1'b1;
      magnitude_y_greater = difference_negative;
      magnitude_equal     = difference_zero;
    end else if (!difference_negative) begin
      magnitude_decided   = |difference[SUM_W-2:NEAR_BIT];
      magnitude_y_greater = 1'b0;
    end else begin
      magnitude_decided   = !(&difference[SUM_W-2:NEAR_BIT]);
      magnitude_y_greater = 1'b1;
    end
    if (c_decided_reg) begin
      y_wins_next = c_decided_y_wins_reg;
    end else if (magnitude_equal) begin
      y_wins_next = c_y_first_reg;
    end else begin
      y_wins_next = c_negative_reg ? !magnitude_y_greater : magnitude_y_greater;
    end
  end

  // Take the exact result of a near tie
  wire resolve_y_wins = resolve_equal ? s_y_first_reg : (s_negative_reg == resolve_x_greater);

  // Register the decision and its winner
  always @(posedge clk) begin
    if (advance) begin
      s_tag_reg <= c_tag_reg;
      s_x_reg <= c_x_reg;
      s_y_reg <= c_y_reg;
      s_negative_reg <= c_negative_reg;
      s_y_first_reg <= c_y_first_reg;
    end
  end

  // Keep the last winner until the next valid pair, so that it can serve as
  // the running best
  always @(posedge clk) begin
    if (advance && c_valid_reg) begin
      s_w_reg <= y_wins_next ? c_y_reg : c_x_reg;
    end else if (resolve) begin
      s_w_reg <= resolve_y_wins ? s_y_reg : s_x_reg;
    end
  end

  // Valid and near-tie flags
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      p_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      s_valid_reg <= 1'b0;
      s_near_reg  <= 1'b0;
    end else if (advance) begin
      p_valid_reg <= in_valid;
      c_valid_reg <= p_valid_reg;
      s_valid_reg <= c_valid_reg;
      s_near_reg  <= c_valid_reg && !c_decided_reg && !magnitude_decided;
    end else if (resolve) begin
      s_near_reg <= 1'b0;
    end
  end

  assign out_valid = s_valid_reg;
  assign out_tag = s_tag_reg;
  assign out_near = s_near_reg;
  assign out_x_payload = s_x_reg[PAYLOAD_W-1:0];
  assign out_y_payload = s_y_reg[PAYLOAD_W-1:0];
  assign w_cand = s_w_reg;

endmodule
