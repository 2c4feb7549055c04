// Peak running best

`include "ill_ste_defs.vh"

module ill_ste_peak_best #(
    parameter MANT_W = 32,
    parameter EXP_Q_W = 7,
    parameter EXP_E_W = 6,
    parameter CLASS_W = 2,
    parameter TAG_W = 8,
    parameter TAG_GROUP_FIRST = 3,
    parameter CAND_W = 1 + 1 + CLASS_W + `ILL_LAG_A_W + `ILL_LAG_L_W + 2 * MANT_W + EXP_Q_W + EXP_E_W + 2 * `ILL_ACC_W
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire advance,
    input wire s_group_valid,
    input wire [TAG_W-1:0] s_group_tag,
    input wire [CAND_W-1:0] s_group_cand,
    output wire m_best_valid,
    output wire [TAG_W-1:0] m_best_tag,
    output wire [CAND_W-1:0] m_best_cand,
    output wire near,
    output wire [2*`ILL_ACC_W-1:0] near_x_payload,
    output wire [2*`ILL_ACC_W-1:0] near_y_payload,
    input wire resolve,
    input wire resolve_x_greater,
    input wire resolve_equal
);

  localparam PAYLOAD_W = 2 * `ILL_ACC_W;
  localparam CAND_LEGAL = PAYLOAD_W + EXP_E_W + MANT_W + EXP_Q_W + MANT_W + `ILL_LAG_L_W + `ILL_LAG_A_W + CLASS_W;

  // Groups arrive at least as far apart as the comparator is deep, and its
  // winner holds between groups, so the next group meets the settled best
  // straight from the comparator's output register.
  wire best_valid;
  wire [CAND_W-1:0] best_w;

  // A kernel's first group meets no earlier best
  wire [CAND_W-1:0] best_x = {
    best_w[CAND_W-1:CAND_LEGAL+1], best_w[CAND_LEGAL] && !s_group_tag[TAG_GROUP_FIRST], best_w[CAND_LEGAL-1:0]
  };

  ill_ste_peak_cmp #(
      .MANT_W(MANT_W),
      .EXP_Q_W(EXP_Q_W),
      .EXP_E_W(EXP_E_W),
      .CLASS_W(CLASS_W),
      .PAYLOAD_W(PAYLOAD_W),
      .TAG_W(TAG_W),
      .CAND_W(CAND_W)
  ) u_cmp (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .advance(advance),
      .in_valid(s_group_valid),
      .in_tag(s_group_tag),
      .x_cand(best_x),
      .y_cand(s_group_cand),
      .out_valid(best_valid),
      .out_tag(m_best_tag),
      .out_near(near),
      .out_x_payload(near_x_payload),
      .out_y_payload(near_y_payload),
      .resolve(resolve),
      .resolve_x_greater(resolve_x_greater),
      .resolve_equal(resolve_equal),
      .w_cand(best_w)
  );

  assign m_best_valid = best_valid;
  assign m_best_cand  = best_w;

endmodule
