// Peak lag reduction tree

`include "ill_ste_defs.vh"

module ill_ste_peak_tree #(
    parameter MANT_W = 32,
    parameter EXP_Q_W = 7,
    parameter EXP_E_W = 6,
    parameter CLASS_W = 2,
    parameter TAG_W = 8,
    parameter TAG_BEAT = 0,
    parameter CAND_W = 1 + 1 + CLASS_W + `ILL_LAG_A_W + `ILL_LAG_L_W + 2 * MANT_W + EXP_Q_W + EXP_E_W + 2 * `ILL_ACC_W,
    parameter BEAT_LANES = `ILL_PEAK_LAGS_PER_CYCLE,
    parameter BEAT_LEVELS = 2,
    parameter NODES = 3 + BEAT_LEVELS
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire advance,
    input wire front_move,
    input wire [BEAT_LANES-1:0] beat_legal,
    input wire [BEAT_LANES*`ILL_ACC_W-1:0] beat_corr,
    input wire [BEAT_LANES*`ILL_ACC_W-1:0] beat_energy,
    input wire [`ILL_LAG_A_W-1:0] beat_lag_a,
    input wire [`ILL_LAG_L_W-1:0] beat_lag_l,
    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    output wire [BEAT_LANES*2*`ILL_ACC_W-1:0] lane_payload,
    output wire m_group_valid,
    output wire [TAG_W-1:0] m_group_tag,
    output wire [CAND_W-1:0] m_group_cand,
    output wire [NODES-1:0] node_near,
    output wire [NODES*2*`ILL_ACC_W-1:0] node_x_payload,
    output wire [NODES*2*`ILL_ACC_W-1:0] node_y_payload,
    input wire [NODES-1:0] node_resolve,
    input wire resolve_x_greater,
    input wire resolve_equal
);

  localparam ACC_W = `ILL_ACC_W;
  localparam LAG_A_W = `ILL_LAG_A_W;
  localparam LAG_L_W = `ILL_LAG_L_W;
  localparam PAYLOAD_W = 2 * ACC_W;

  // Candidate fields
  localparam CAND_EXP_E = PAYLOAD_W;
  localparam CAND_MANT_E = CAND_EXP_E + EXP_E_W;
  localparam CAND_EXP_Q = CAND_MANT_E + MANT_W;
  localparam CAND_MANT_Q = CAND_EXP_Q + EXP_Q_W;
  localparam CAND_LAG_L = CAND_MANT_Q + MANT_W;
  localparam CAND_LAG_A = CAND_LAG_L + LAG_L_W;
  localparam CAND_CLASS = CAND_LAG_A + LAG_A_W;
  localparam CAND_LEGAL = CAND_CLASS + CLASS_W;
  localparam CAND_INEXACT = CAND_LEGAL + 1;

  // Nodes: two lane pairs, the beat, then one per beat level
  localparam NODE_BEAT = 2;

  // Normalize the lags of a beat
  wire [BEAT_LANES*CAND_W-1:0] lane_cand;
  genvar lane;
  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_lane
      localparam [LAG_A_W-1:0] LANE_STEP = lane;
      wire [CAND_W-1:0] cand;

      ill_ste_peak_prep #(
          .MANT_W (MANT_W),
          .EXP_Q_W(EXP_Q_W),
          .EXP_E_W(EXP_E_W),
          .CLASS_W(CLASS_W)
      ) u_prep (
          .clk(clk),
          .enable(front_move),
          .in_legal(beat_legal[lane]),
          .in_corr(beat_corr[lane*ACC_W+:ACC_W]),
          .in_energy(beat_energy[lane*ACC_W+:ACC_W]),
          .in_lag_a(beat_lag_a + LANE_STEP),
          .in_lag_l(beat_lag_l),
          .out_legal(cand[CAND_LEGAL]),
          .out_class(cand[CAND_CLASS+:CLASS_W]),
          .out_lag_a(cand[CAND_LAG_A+:LAG_A_W]),
          .out_lag_l(cand[CAND_LAG_L+:LAG_L_W]),
          .out_mant_q(cand[CAND_MANT_Q+:MANT_W]),
          .out_exp_q(cand[CAND_EXP_Q+:EXP_Q_W]),
          .out_mant_e(cand[CAND_MANT_E+:MANT_W]),
          .out_exp_e(cand[CAND_EXP_E+:EXP_E_W]),
          .out_inexact(cand[CAND_INEXACT]),
          .out_corr(cand[ACC_W+:ACC_W]),
          .out_energy(cand[0+:ACC_W])
      );

      assign lane_cand[lane*CAND_W+:CAND_W] = cand;
      assign lane_payload[lane*PAYLOAD_W+:PAYLOAD_W] = cand[PAYLOAD_W-1:0];
    end
  endgenerate

  // Winners, one stream per tree level
  wire [NODES-1:0] stream_valid;
  wire [NODES*TAG_W-1:0] stream_tag;
  wire [NODES*CAND_W-1:0] stream_cand;

  // Reduce lane pairs, then the beat
  genvar pair;
  generate
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_pair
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
          .in_valid(in_valid),
          .in_tag(in_tag),
          .x_cand(lane_cand[(2*pair)*CAND_W+:CAND_W]),
          .y_cand(lane_cand[(2*pair+1)*CAND_W+:CAND_W]),
          .out_valid(stream_valid[pair]),
          .out_tag(stream_tag[pair*TAG_W+:TAG_W]),
          .out_near(node_near[pair]),
          .out_x_payload(node_x_payload[pair*PAYLOAD_W+:PAYLOAD_W]),
          .out_y_payload(node_y_payload[pair*PAYLOAD_W+:PAYLOAD_W]),
          .resolve(node_resolve[pair]),
          .resolve_x_greater(resolve_x_greater),
          .resolve_equal(resolve_equal),
          .w_cand(stream_cand[pair*CAND_W+:CAND_W])
      );
    end
  endgenerate

  ill_ste_peak_cmp #(
      .MANT_W(MANT_W),
      .EXP_Q_W(EXP_Q_W),
      .EXP_E_W(EXP_E_W),
      .CLASS_W(CLASS_W),
      .PAYLOAD_W(PAYLOAD_W),
      .TAG_W(TAG_W),
      .CAND_W(CAND_W)
  ) u_beat_cmp (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .advance(advance),
      .in_valid(stream_valid[0]),
      .in_tag(stream_tag[0+:TAG_W]),
      .x_cand(stream_cand[0+:CAND_W]),
      .y_cand(stream_cand[CAND_W+:CAND_W]),
      .out_valid(stream_valid[NODE_BEAT]),
      .out_tag(stream_tag[NODE_BEAT*TAG_W+:TAG_W]),
      .out_near(node_near[NODE_BEAT]),
      .out_x_payload(node_x_payload[NODE_BEAT*PAYLOAD_W+:PAYLOAD_W]),
      .out_y_payload(node_y_payload[NODE_BEAT*PAYLOAD_W+:PAYLOAD_W]),
      .resolve(node_resolve[NODE_BEAT]),
      .resolve_x_greater(resolve_x_greater),
      .resolve_equal(resolve_equal),
      .w_cand(stream_cand[NODE_BEAT*CAND_W+:CAND_W])
  );

  // Pair beats, then pairs of beats, holding the earlier one of each pair
  genvar level;
  generate
    for (level = 0; level < BEAT_LEVELS; level = level + 1) begin : g_level
      localparam NODE = NODE_BEAT + 1 + level;
      reg [CAND_W-1:0] pending_reg;
      wire level_valid = stream_valid[NODE-1];
      wire [TAG_W-1:0] level_tag = stream_tag[(NODE-1)*TAG_W+:TAG_W];
      wire [CAND_W-1:0] level_cand = stream_cand[(NODE-1)*CAND_W+:CAND_W];
      wire second = level_tag[TAG_BEAT+level];

      always @(posedge clk) begin
        if (advance && level_valid && !second) begin
          pending_reg <= level_cand;
        end
      end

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
          .in_valid(level_valid && second),
          .in_tag(level_tag),
          .x_cand(pending_reg),
          .y_cand(level_cand),
          .out_valid(stream_valid[NODE]),
          .out_tag(stream_tag[NODE*TAG_W+:TAG_W]),
          .out_near(node_near[NODE]),
          .out_x_payload(node_x_payload[NODE*PAYLOAD_W+:PAYLOAD_W]),
          .out_y_payload(node_y_payload[NODE*PAYLOAD_W+:PAYLOAD_W]),
          .resolve(node_resolve[NODE]),
          .resolve_x_greater(resolve_x_greater),
          .resolve_equal(resolve_equal),
          .w_cand(stream_cand[NODE*CAND_W+:CAND_W])
      );
    end
  endgenerate

  assign m_group_valid = stream_valid[NODES-1];
  assign m_group_tag   = stream_tag[(NODES-1)*TAG_W+:TAG_W];
  assign m_group_cand  = stream_cand[(NODES-1)*CAND_W+:CAND_W];

  // The second lane pair's stream is consumed through the beat node
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pair = ^{stream_valid[1], stream_tag[TAG_W+:TAG_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
