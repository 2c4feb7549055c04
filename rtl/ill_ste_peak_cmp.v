// Peak score comparator

`include "ill_ste_defs.vh"

module ill_ste_peak_cmp #(
    parameter MANT_W = 16,
    parameter EXP_Q_W = 7,
    parameter EXP_E_W = 6,
    parameter CLASS_W = 2,
    parameter PAYLOAD_W = 96,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire advance,
    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire x_legal,
    input wire [CLASS_W-1:0] x_class,
    input wire [`ILL_LAG_A_W-1:0] x_lag_a,
    input wire [`ILL_LAG_L_W-1:0] x_lag_l,
    input wire [MANT_W-1:0] x_mant_q,
    input wire [EXP_Q_W-1:0] x_exp_q,
    input wire [MANT_W-1:0] x_mant_e,
    input wire [EXP_E_W-1:0] x_exp_e,
    input wire [PAYLOAD_W-1:0] x_payload,
    input wire y_legal,
    input wire [CLASS_W-1:0] y_class,
    input wire [`ILL_LAG_A_W-1:0] y_lag_a,
    input wire [`ILL_LAG_L_W-1:0] y_lag_l,
    input wire [MANT_W-1:0] y_mant_q,
    input wire [EXP_Q_W-1:0] y_exp_q,
    input wire [MANT_W-1:0] y_mant_e,
    input wire [EXP_E_W-1:0] y_exp_e,
    input wire [PAYLOAD_W-1:0] y_payload,
    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire out_near,
    output wire [PAYLOAD_W-1:0] out_x_payload,
    output wire [PAYLOAD_W-1:0] out_y_payload,
    input wire resolve,
    input wire resolve_x_greater,
    input wire resolve_equal,
    output wire w_legal,
    output wire [CLASS_W-1:0] w_class,
    output wire [`ILL_LAG_A_W-1:0] w_lag_a,
    output wire [`ILL_LAG_L_W-1:0] w_lag_l,
    output wire [MANT_W-1:0] w_mant_q,
    output wire [EXP_Q_W-1:0] w_exp_q,
    output wire [MANT_W-1:0] w_mant_e,
    output wire [EXP_E_W-1:0] w_exp_e,
    output wire [PAYLOAD_W-1:0] w_payload
);

  // Score classes, ranked negative, zero, positive
  localparam [CLASS_W-1:0] CLASS_ZERO = 2'd0;
  localparam [CLASS_W-1:0] CLASS_POSITIVE = 2'd1;
  localparam [CLASS_W-1:0] CLASS_NEGATIVE = 2'd2;

  localparam PRODUCT_W = 2 * MANT_W;
  localparam DIFF_W = EXP_Q_W + 3;
  localparam ALIGN_W = PRODUCT_W + 3;

  // Truncated mantissas keep each side within 2^-(MANT_W-4) of its exact
  // value, so a difference below 2^(MANT_W+6) of the aligned products may be
  // either way and goes to the exact comparison.
  localparam NEAR_BIT = MANT_W + 6;
  localparam [DIFF_W-1:0] DIFF_ALIGN_MAX = 2;

  localparam CAND_W = 1 + CLASS_W + `ILL_LAG_A_W + `ILL_LAG_L_W + 2 * MANT_W + EXP_Q_W + EXP_E_W + PAYLOAD_W;

  wire [CAND_W-1:0] x_cand = {
    x_legal, x_class, x_lag_a, x_lag_l, x_mant_q, x_exp_q, x_mant_e, x_exp_e, x_payload
  };
  wire [CAND_W-1:0] y_cand = {
    y_legal, y_class, y_lag_a, y_lag_l, y_mant_q, y_exp_q, y_mant_e, y_exp_e, y_payload
  };

  // Product stage
  reg m_valid_reg;
  reg [TAG_W-1:0] m_tag_reg;
  reg [CAND_W-1:0] m_x_reg;
  reg [CAND_W-1:0] m_y_reg;
  reg [PRODUCT_W-1:0] m_product_x_reg;
  reg [PRODUCT_W-1:0] m_product_y_reg;
  reg m_diff_negative_reg;
  reg m_diff_far_reg;
  reg [1:0] m_shift_reg;
  reg m_decided_reg;
  reg m_decided_y_wins_reg;
  reg m_negative_reg;
  reg m_y_first_reg;

  // Decision stage
  reg s_valid_reg;
  reg [TAG_W-1:0] s_tag_reg;
  reg [CAND_W-1:0] s_x_reg;
  reg [CAND_W-1:0] s_y_reg;
  reg s_near_reg;
  reg s_y_wins_reg;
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

  // Multiply mantissas
  always @(posedge clk) begin
    if (advance) begin
      m_tag_reg <= in_tag;
      m_x_reg <= x_cand;
      m_y_reg <= y_cand;
      m_product_x_reg <= x_mant_q * y_mant_e;
      m_product_y_reg <= y_mant_q * x_mant_e;
      m_diff_negative_reg <= diff_negative;
      m_diff_far_reg <= (diff_magnitude > DIFF_ALIGN_MAX);
      m_shift_reg <= diff_magnitude[1:0];
      m_decided_reg <= decided;
      m_decided_y_wins_reg <= decided_y_wins;
      m_negative_reg <= (x_class == CLASS_NEGATIVE);
      m_y_first_reg <= y_first;
    end
  end

  reg [ALIGN_W-1:0] aligned_x;
  reg [ALIGN_W-1:0] aligned_y;
  reg [ALIGN_W:0] difference;
  reg magnitude_decided;
  reg magnitude_y_greater;
  reg y_wins_next;

  // Align the products and test the margin
  always @(*) begin
    aligned_x = {{(ALIGN_W - PRODUCT_W) {1'b0}}, m_product_x_reg};
    aligned_y = {{(ALIGN_W - PRODUCT_W) {1'b0}}, m_product_y_reg};
    if (!m_diff_negative_reg) begin
      aligned_x = aligned_x << m_shift_reg;
    end else begin
      aligned_y = aligned_y << m_shift_reg;
    end
    difference = {1'b0, aligned_x} - {1'b0, aligned_y};
    if (m_diff_far_reg) begin
      magnitude_decided   = 1'b1;
      magnitude_y_greater = m_diff_negative_reg;
    end else if (!difference[ALIGN_W]) begin
      magnitude_decided   = |difference[ALIGN_W-1:NEAR_BIT];
      magnitude_y_greater = 1'b0;
    end else begin
      magnitude_decided   = !(&difference[ALIGN_W-1:NEAR_BIT]);
      magnitude_y_greater = 1'b1;
    end
    if (m_decided_reg) begin
      y_wins_next = m_decided_y_wins_reg;
    end else begin
      y_wins_next = m_negative_reg ? !magnitude_y_greater : magnitude_y_greater;
    end
  end

  // Register the decision
  always @(posedge clk) begin
    if (advance) begin
      s_tag_reg <= m_tag_reg;
      s_x_reg <= m_x_reg;
      s_y_reg <= m_y_reg;
      s_y_wins_reg <= y_wins_next;
      s_negative_reg <= m_negative_reg;
      s_y_first_reg <= m_y_first_reg;
    end else if (resolve) begin
      if (resolve_equal) begin
        s_y_wins_reg <= s_y_first_reg;
      end else begin
        s_y_wins_reg <= (s_negative_reg == resolve_x_greater);
      end
    end
  end

  // Valid and near-tie flags
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      m_valid_reg <= 1'b0;
      s_valid_reg <= 1'b0;
      s_near_reg  <= 1'b0;
    end else if (advance) begin
      m_valid_reg <= in_valid;
      s_valid_reg <= m_valid_reg;
      s_near_reg  <= m_valid_reg && !m_decided_reg && !magnitude_decided;
    end else if (resolve) begin
      s_near_reg <= 1'b0;
    end
  end

  wire [CAND_W-1:0] winner = s_y_wins_reg ? s_y_reg : s_x_reg;

  assign out_valid = s_valid_reg;
  assign out_tag = s_tag_reg;
  assign out_near = s_near_reg;
  assign out_x_payload = s_x_reg[PAYLOAD_W-1:0];
  assign out_y_payload = s_y_reg[PAYLOAD_W-1:0];
  assign {w_legal, w_class, w_lag_a, w_lag_l, w_mant_q, w_exp_q, w_mant_e, w_exp_e, w_payload} = winner;

endmodule
