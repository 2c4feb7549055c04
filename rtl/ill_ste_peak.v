// Peak search and normalization

`include "ill_ste_defs.vh"

module ill_ste_peak #(
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire s_group_valid,
    output wire s_group_ready,
    input wire [`ILL_GH_W-1:0] s_group_header,
    input wire [`ILL_KS_W-1:0] s_group_kernel,
    input wire [LANES*`ILL_ACC_W-1:0] s_group_corr,
    input wire [LANES*`ILL_ACC_W-1:0] s_group_energy,
    input wire [`ILL_ACC_W-1:0] s_group_kernel_energy,
    output wire m_peak_valid,
    input wire m_peak_ready,
    output wire [`ILL_PK_W-1:0] m_peak_data
);

  localparam ACC_W = `ILL_ACC_W;
  localparam LAG_A_W = `ILL_LAG_A_W;
  localparam LAG_L_W = `ILL_LAG_L_W;
  localparam BEAT_LANES = `ILL_PEAK_LAGS_PER_CYCLE;
  localparam BEATS = LANES / BEAT_LANES;
  localparam BEAT_W = 2;
  localparam [BEAT_W-1:0] BEAT_LAST = BEATS[BEAT_W-1:0] - 1'b1;
  localparam BEAT_LEVELS = (BEATS == 4) ? 2 : ((BEATS == 2) ? 1 : 0);
  localparam GROUP_MASK_W = 16;

  // Comparator nodes: two for lane pairs, one per beat, one per beat level
  // and the running best
  localparam NODES = 4 + BEAT_LEVELS;
  localparam NODE_W = 3;
  localparam NODE_BEST = NODES - 1;

  // Candidate fields
  // Keep 32-bit mantissas. Scores of envelope data often differ by 2^-17 or
  // less near the peak, and a narrower rounded compare sends most of those
  // pairs to the slow exact comparison.
  localparam MANT_W = 32;
  localparam EXP_Q_W = 7;
  localparam EXP_E_W = 6;
  localparam CLASS_W = 2;
  localparam PAYLOAD_W = 2 * ACC_W;
  localparam CAND_EXP_E = PAYLOAD_W;
  localparam CAND_MANT_E = CAND_EXP_E + EXP_E_W;
  localparam CAND_EXP_Q = CAND_MANT_E + MANT_W;
  localparam CAND_MANT_Q = CAND_EXP_Q + EXP_Q_W;
  localparam CAND_LAG_L = CAND_MANT_Q + MANT_W;
  localparam CAND_LAG_A = CAND_LAG_L + LAG_L_W;
  localparam CAND_CLASS = CAND_LAG_A + LAG_A_W;
  localparam CAND_LEGAL = CAND_CLASS + CLASS_W;
  localparam CAND_W = CAND_LEGAL + 1;

  // Row and kernel numbering
  localparam SEQ_W = 3;
  localparam SLOT_W = 2;
  localparam KTAG_W = 3;
  localparam QUAD_W = 6;
  localparam [SEQ_W-1:0] ROWS_OPEN_MAX = 1;

  // Beat tag fields
  localparam TAG_BEAT = 0;
  localparam TAG_BEAT_LAST = TAG_BEAT + BEAT_W;
  localparam TAG_GROUP_FIRST = TAG_BEAT_LAST + 1;
  localparam TAG_GROUP_LAST = TAG_GROUP_FIRST + 1;
  localparam TAG_ROW_LAST = TAG_GROUP_LAST + 1;
  localparam TAG_SEQ = TAG_ROW_LAST + 1;
  localparam TAG_ROW_LAG = TAG_SEQ + SEQ_W;
  localparam TAG_KTAG = TAG_ROW_LAG + LAG_L_W;
  localparam TAG_W = TAG_KTAG + KTAG_W;

  // Row event fields
  localparam EVENT_ENERGY = 0;
  localparam EVENT_CORR = EVENT_ENERGY + ACC_W;
  localparam EVENT_LAG_L = EVENT_CORR + ACC_W;
  localparam EVENT_LAG_A = EVENT_LAG_L + LAG_L_W;
  localparam EVENT_LEGAL = EVENT_LAG_A + LAG_A_W;
  localparam EVENT_KTAG = EVENT_LEGAL + 1;
  localparam EVENT_SEQ = EVENT_KTAG + KTAG_W;
  localparam EVENT_ROW_LAG = EVENT_SEQ + SEQ_W;
  localparam EVENT_KERNEL_LAST = EVENT_ROW_LAG + LAG_L_W;
  localparam EVENT_W = EVENT_KERNEL_LAST + 1;
  localparam EVENT_DEPTH = 4;
  localparam KERNEL_INFO_W = `ILL_KS_W + ACC_W;
  localparam KERNEL_DEPTH = 8;

  // Input group
  reg in_valid_reg;
  reg [`ILL_GH_W-1:0] in_header_reg;
  reg [QUAD_W-1:0] in_a_lo_quad_reg;
  reg in_empty_reg;
  reg [LANES*ACC_W-1:0] in_corr_reg;
  reg [LANES*ACC_W-1:0] in_energy_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg row_start_reg;
  reg spacing_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [KTAG_W-1:0] ktag_reg;

  // Normalize stages
  reg r1_valid_reg;
  reg r2_valid_reg;
  reg r3_valid_reg;
  reg [TAG_W-1:0] r1_tag_reg;
  reg [TAG_W-1:0] r2_tag_reg;
  reg [TAG_W-1:0] r3_tag_reg;
  reg r1_row_first_reg;
  reg r2_row_first_reg;
  reg r3_row_first_reg;
  reg [QUAD_W-1:0] r1_quad_reg;
  reg [QUAD_W-1:0] r2_quad_reg;
  reg [QUAD_W-1:0] r3_quad_reg;

  wire kernel_ready;
  wire [SEQ_W-1:0] release_seq;
  wire [NODES-1:0] node_near;
  wire [NODES*PAYLOAD_W-1:0] node_x_payload;
  wire [NODES*PAYLOAD_W-1:0] node_y_payload;
  wire [NODES-1:0] node_resolve;
  wire exact_ready;
  wire exact_valid;
  wire exact_x_greater;
  wire exact_equal;

  // Freeze the search while a near tie is resolved exactly
  wire freeze = |node_near;
  wire advance = !freeze;

  // Hold the normalize stages while the slot of the row four back is still needed
  wire [SEQ_W-1:0] rows_open = r3_tag_reg[TAG_SEQ+:SEQ_W] - release_seq;
  wire front_hold = r3_valid_reg && r3_row_first_reg && (rows_open > ROWS_OPEN_MAX);
  wire front_move = advance && !front_hold;

  // Issue one beat of four lags
  wire [LAG_A_W-1:0] group_lag_a = in_header_reg[`ILL_GH_LAG_A];
  wire [LAG_L_W-1:0] group_lag_l = in_header_reg[`ILL_GH_LAG_L];
  wire [GROUP_MASK_W-1:0] group_mask = in_header_reg[`ILL_GH_MASK];
  wire group_first = in_header_reg[`ILL_GH_FIRST];
  wire group_last = in_header_reg[`ILL_GH_LAST];
  wire group_row_last = in_header_reg[`ILL_GH_ROW_LAST] || group_last;
  wire group_empty = in_empty_reg;
  wire beat_last = (beat_reg == BEAT_LAST);
  wire spacing_ok = (BEATS > 1) || !spacing_reg;
  wire issue = in_valid_reg && front_move && spacing_ok;
  wire row_first = (beat_reg == {BEAT_W{1'b0}}) && (row_start_reg || group_first);
  wire kernel_start = (beat_reg == {BEAT_W{1'b0}}) && group_first;
  wire [SEQ_W-1:0] issue_seq = row_first ? (seq_reg + 1'b1) : seq_reg;
  wire [KTAG_W-1:0] issue_ktag = kernel_start ? (ktag_reg + 1'b1) : ktag_reg;
  wire [QUAD_W-1:0] group_quad = group_lag_a[LAG_A_W-1:2] - in_a_lo_quad_reg;
  wire [QUAD_W-1:0] issue_quad = group_quad + {{(QUAD_W - BEAT_W) {1'b0}}, beat_reg};
  wire [TAG_W-1:0] issue_tag = {
    issue_ktag, group_lag_l, issue_seq, group_row_last, group_last, group_first, beat_last, beat_reg
  };
  reg [BEAT_LANES*ACC_W-1:0] beat_corr;
  reg [BEAT_LANES*ACC_W-1:0] beat_energy;
  reg [BEAT_LANES-1:0] beat_mask;
  integer beat;

  // Select the lanes of the beat
  always @(*) begin
    beat_corr   = in_corr_reg[BEAT_LANES*ACC_W-1:0];
    beat_energy = in_energy_reg[BEAT_LANES*ACC_W-1:0];
    beat_mask   = group_mask[BEAT_LANES-1:0];
    for (beat = 1; beat < BEATS; beat = beat + 1) begin
      if (beat_reg == beat[BEAT_W-1:0]) begin
        beat_corr   = in_corr_reg[beat*BEAT_LANES*ACC_W+:BEAT_LANES*ACC_W];
        beat_energy = in_energy_reg[beat*BEAT_LANES*ACC_W+:BEAT_LANES*ACC_W];
        beat_mask   = group_mask[beat*BEAT_LANES+:BEAT_LANES];
      end
    end
  end

  wire group_accept = s_group_valid && s_group_ready;

  // Groups start a multiple of four lags after a_lo, so its low bits are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LAG_A_W-1:0] accept_a_lo = s_group_kernel[`ILL_KS_A_LO];
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_group_ready = aresetn && kernel_ready && (!in_valid_reg || (issue && beat_last));

  // Take a group
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      in_valid_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      if (group_accept) begin
        in_valid_reg <= 1'b1;
      end else if (issue && beat_last) begin
        in_valid_reg <= 1'b0;
      end
      if (issue) begin
        beat_reg <= beat_last ? {BEAT_W{1'b0}} : (beat_reg + 1'b1);
      end
    end
  end

  always @(posedge aclk) begin
    if (group_accept) begin
      in_header_reg <= s_group_header;
      in_a_lo_quad_reg <= accept_a_lo[LAG_A_W-1:2];
      in_empty_reg <= s_group_kernel[`ILL_KS_EMPTY];
      in_corr_reg <= s_group_corr;
      in_energy_reg <= s_group_energy;
    end
  end

  // Number rows and kernels
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      row_start_reg <= 1'b1;
      spacing_reg <= 1'b0;
      seq_reg <= {SEQ_W{1'b1}};
      ktag_reg <= {KTAG_W{1'b1}};
    end else if (front_move) begin
      spacing_reg <= issue;
      if (issue) begin
        row_start_reg <= beat_last && group_row_last;
        seq_reg <= issue_seq;
        ktag_reg <= issue_ktag;
      end
    end
  end

  // Move beat control down the normalize stages
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
    end else if (front_move) begin
      r1_valid_reg <= issue;
      r2_valid_reg <= r1_valid_reg;
      r3_valid_reg <= r2_valid_reg;
    end
  end

  always @(posedge aclk) begin
    if (front_move) begin
      r1_tag_reg <= issue_tag;
      r2_tag_reg <= r1_tag_reg;
      r3_tag_reg <= r2_tag_reg;
      r1_row_first_reg <= row_first;
      r2_row_first_reg <= r1_row_first_reg;
      r3_row_first_reg <= r2_row_first_reg;
      r1_quad_reg <= issue_quad;
      r2_quad_reg <= r1_quad_reg;
      r3_quad_reg <= r2_quad_reg;
    end
  end

  // Keep the kernel sideband and energy for the neighbour reader
  wire kernel_valid;
  wire kernel_pop;
  wire [KERNEL_INFO_W-1:0] kernel_info;
  wire [$clog2(KERNEL_DEPTH+1)-1:0] kernel_count;

  ill_ste_fifo #(
      .WIDTH(KERNEL_INFO_W),
      .DEPTH(KERNEL_DEPTH)
  ) u_kernel_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(group_accept && s_group_header[`ILL_GH_FIRST]),
      .s_ready(kernel_ready),
      .s_data({s_group_kernel, s_group_kernel_energy}),
      .m_valid(kernel_valid),
      .m_ready(kernel_pop),
      .m_data(kernel_info),
      .count(kernel_count)
  );

  // Normalize four lags
  wire [BEAT_LANES*CAND_W-1:0] lane_cand;
  genvar lane;
  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_lane
      wire [ CAND_W-1:0] cand;
      wire [  ACC_W-1:0] corr;
      wire [  ACC_W-1:0] energy;
      wire [LAG_A_W-1:0] lane_step = BEAT_LANES * beat_reg + lane;

      ill_ste_peak_prep #(
          .MANT_W (MANT_W),
          .EXP_Q_W(EXP_Q_W),
          .EXP_E_W(EXP_E_W),
          .CLASS_W(CLASS_W)
      ) u_prep (
          .clk(aclk),
          .enable(front_move),
          .in_legal(beat_mask[lane] && !group_empty),
          .in_corr(beat_corr[lane*ACC_W+:ACC_W]),
          .in_energy(beat_energy[lane*ACC_W+:ACC_W]),
          .in_lag_a(group_lag_a + lane_step),
          .in_lag_l(group_lag_l),
          .out_legal(cand[CAND_LEGAL]),
          .out_class(cand[CAND_CLASS+:CLASS_W]),
          .out_lag_a(cand[CAND_LAG_A+:LAG_A_W]),
          .out_lag_l(cand[CAND_LAG_L+:LAG_L_W]),
          .out_mant_q(cand[CAND_MANT_Q+:MANT_W]),
          .out_exp_q(cand[CAND_EXP_Q+:EXP_Q_W]),
          .out_mant_e(cand[CAND_MANT_E+:MANT_W]),
          .out_exp_e(cand[CAND_EXP_E+:EXP_E_W]),
          .out_corr(corr),
          .out_energy(energy)
      );

      assign cand[PAYLOAD_W-1:0] = {corr, energy};
      assign lane_cand[lane*CAND_W+:CAND_W] = cand;
    end
  endgenerate

  // Store the beat in the ring
  wire [BEAT_LANES*PAYLOAD_W-1:0] ring_write_data;
  wire [2*ACC_W-1:0] ring_read_data;
  wire ring_read_valid;
  wire [SLOT_W-1:0] ring_read_slot;
  wire [LAG_A_W-1:0] ring_read_offset;
  wire [KTAG_W-1:0] ring_read_ktag;
  wire [LAG_L_W-1:0] ring_read_lag_l;
  wire ring_read_tag_match;

  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_ring_lane
      assign ring_write_data[lane*PAYLOAD_W+:PAYLOAD_W] = lane_cand[lane*CAND_W+:PAYLOAD_W];
    end
  endgenerate

  ill_ste_peak_ring #(
      .SLOT_W(SLOT_W),
      .KTAG_W(KTAG_W)
  ) u_ring (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .write_valid(r3_valid_reg && front_move),
      .write_row_first(r3_row_first_reg),
      .write_slot(r3_tag_reg[TAG_SEQ+:SLOT_W]),
      .write_quad(r3_quad_reg),
      .write_ktag(r3_tag_reg[TAG_KTAG+:KTAG_W]),
      .write_lag_l(r3_tag_reg[TAG_ROW_LAG+:LAG_L_W]),
      .write_data(ring_write_data),
      .read_valid(ring_read_valid),
      .read_slot(ring_read_slot),
      .read_offset(ring_read_offset),
      .read_ktag(ring_read_ktag),
      .read_lag_l(ring_read_lag_l),
      .read_data(ring_read_data),
      .read_tag_match(ring_read_tag_match)
  );

  // Reduce lane pairs
  wire [1:0] pair_valid;
  wire [2*TAG_W-1:0] pair_tag;
  wire [2*CAND_W-1:0] pair_cand;
  genvar pair;
  generate
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_pair
      wire [CAND_W-1:0] x_cand = lane_cand[(2*pair)*CAND_W+:CAND_W];
      wire [CAND_W-1:0] y_cand = lane_cand[(2*pair+1)*CAND_W+:CAND_W];
      wire [CAND_W-1:0] w_cand;

      ill_ste_peak_cmp #(
          .MANT_W(MANT_W),
          .EXP_Q_W(EXP_Q_W),
          .EXP_E_W(EXP_E_W),
          .CLASS_W(CLASS_W),
          .PAYLOAD_W(PAYLOAD_W),
          .TAG_W(TAG_W)
      ) u_cmp (
          .clk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .advance(advance),
          .in_valid(r3_valid_reg && !front_hold),
          .in_tag(r3_tag_reg),
          .x_legal(x_cand[CAND_LEGAL]),
          .x_class(x_cand[CAND_CLASS+:CLASS_W]),
          .x_lag_a(x_cand[CAND_LAG_A+:LAG_A_W]),
          .x_lag_l(x_cand[CAND_LAG_L+:LAG_L_W]),
          .x_mant_q(x_cand[CAND_MANT_Q+:MANT_W]),
          .x_exp_q(x_cand[CAND_EXP_Q+:EXP_Q_W]),
          .x_mant_e(x_cand[CAND_MANT_E+:MANT_W]),
          .x_exp_e(x_cand[CAND_EXP_E+:EXP_E_W]),
          .x_payload(x_cand[PAYLOAD_W-1:0]),
          .y_legal(y_cand[CAND_LEGAL]),
          .y_class(y_cand[CAND_CLASS+:CLASS_W]),
          .y_lag_a(y_cand[CAND_LAG_A+:LAG_A_W]),
          .y_lag_l(y_cand[CAND_LAG_L+:LAG_L_W]),
          .y_mant_q(y_cand[CAND_MANT_Q+:MANT_W]),
          .y_exp_q(y_cand[CAND_EXP_Q+:EXP_Q_W]),
          .y_mant_e(y_cand[CAND_MANT_E+:MANT_W]),
          .y_exp_e(y_cand[CAND_EXP_E+:EXP_E_W]),
          .y_payload(y_cand[PAYLOAD_W-1:0]),
          .out_valid(pair_valid[pair]),
          .out_tag(pair_tag[pair*TAG_W+:TAG_W]),
          .out_near(node_near[pair]),
          .out_x_payload(node_x_payload[pair*PAYLOAD_W+:PAYLOAD_W]),
          .out_y_payload(node_y_payload[pair*PAYLOAD_W+:PAYLOAD_W]),
          .resolve(node_resolve[pair]),
          .resolve_x_greater(exact_x_greater),
          .resolve_equal(exact_equal),
          .w_legal(w_cand[CAND_LEGAL]),
          .w_class(w_cand[CAND_CLASS+:CLASS_W]),
          .w_lag_a(w_cand[CAND_LAG_A+:LAG_A_W]),
          .w_lag_l(w_cand[CAND_LAG_L+:LAG_L_W]),
          .w_mant_q(w_cand[CAND_MANT_Q+:MANT_W]),
          .w_exp_q(w_cand[CAND_EXP_Q+:EXP_Q_W]),
          .w_mant_e(w_cand[CAND_MANT_E+:MANT_W]),
          .w_exp_e(w_cand[CAND_EXP_E+:EXP_E_W]),
          .w_payload(w_cand[PAYLOAD_W-1:0])
      );

      assign pair_cand[pair*CAND_W+:CAND_W] = w_cand;
    end
  endgenerate

  // Streams of winners, one per beat level
  wire [BEAT_LEVELS:0] stream_valid;
  wire [(BEAT_LEVELS+1)*TAG_W-1:0] stream_tag;
  wire [(BEAT_LEVELS+1)*CAND_W-1:0] stream_cand;

  // Reduce the beat
  wire [CAND_W-1:0] beat_x = pair_cand[CAND_W-1:0];
  wire [CAND_W-1:0] beat_y = pair_cand[2*CAND_W-1:CAND_W];
  wire [CAND_W-1:0] beat_w;
  localparam NODE_BEAT = 2;

  ill_ste_peak_cmp #(
      .MANT_W(MANT_W),
      .EXP_Q_W(EXP_Q_W),
      .EXP_E_W(EXP_E_W),
      .CLASS_W(CLASS_W),
      .PAYLOAD_W(PAYLOAD_W),
      .TAG_W(TAG_W)
  ) u_beat_cmp (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .advance(advance),
      .in_valid(pair_valid[0]),
      .in_tag(pair_tag[TAG_W-1:0]),
      .x_legal(beat_x[CAND_LEGAL]),
      .x_class(beat_x[CAND_CLASS+:CLASS_W]),
      .x_lag_a(beat_x[CAND_LAG_A+:LAG_A_W]),
      .x_lag_l(beat_x[CAND_LAG_L+:LAG_L_W]),
      .x_mant_q(beat_x[CAND_MANT_Q+:MANT_W]),
      .x_exp_q(beat_x[CAND_EXP_Q+:EXP_Q_W]),
      .x_mant_e(beat_x[CAND_MANT_E+:MANT_W]),
      .x_exp_e(beat_x[CAND_EXP_E+:EXP_E_W]),
      .x_payload(beat_x[PAYLOAD_W-1:0]),
      .y_legal(beat_y[CAND_LEGAL]),
      .y_class(beat_y[CAND_CLASS+:CLASS_W]),
      .y_lag_a(beat_y[CAND_LAG_A+:LAG_A_W]),
      .y_lag_l(beat_y[CAND_LAG_L+:LAG_L_W]),
      .y_mant_q(beat_y[CAND_MANT_Q+:MANT_W]),
      .y_exp_q(beat_y[CAND_EXP_Q+:EXP_Q_W]),
      .y_mant_e(beat_y[CAND_MANT_E+:MANT_W]),
      .y_exp_e(beat_y[CAND_EXP_E+:EXP_E_W]),
      .y_payload(beat_y[PAYLOAD_W-1:0]),
      .out_valid(stream_valid[0]),
      .out_tag(stream_tag[TAG_W-1:0]),
      .out_near(node_near[NODE_BEAT]),
      .out_x_payload(node_x_payload[NODE_BEAT*PAYLOAD_W+:PAYLOAD_W]),
      .out_y_payload(node_y_payload[NODE_BEAT*PAYLOAD_W+:PAYLOAD_W]),
      .resolve(node_resolve[NODE_BEAT]),
      .resolve_x_greater(exact_x_greater),
      .resolve_equal(exact_equal),
      .w_legal(beat_w[CAND_LEGAL]),
      .w_class(beat_w[CAND_CLASS+:CLASS_W]),
      .w_lag_a(beat_w[CAND_LAG_A+:LAG_A_W]),
      .w_lag_l(beat_w[CAND_LAG_L+:LAG_L_W]),
      .w_mant_q(beat_w[CAND_MANT_Q+:MANT_W]),
      .w_exp_q(beat_w[CAND_EXP_Q+:EXP_Q_W]),
      .w_mant_e(beat_w[CAND_MANT_E+:MANT_W]),
      .w_exp_e(beat_w[CAND_EXP_E+:EXP_E_W]),
      .w_payload(beat_w[PAYLOAD_W-1:0])
  );

  assign stream_cand[CAND_W-1:0] = beat_w;

  // Pair beats, then pairs of beats, holding the earlier one of each pair
  genvar level;
  generate
    for (level = 0; level < BEAT_LEVELS; level = level + 1) begin : g_level
      localparam NODE = NODE_BEAT + 1 + level;
      reg [CAND_W-1:0] pending_reg;
      wire in_valid = stream_valid[level];
      wire [TAG_W-1:0] in_tag = stream_tag[level*TAG_W+:TAG_W];
      wire [CAND_W-1:0] y_cand = stream_cand[level*CAND_W+:CAND_W];
      wire second = in_tag[TAG_BEAT+level];
      wire [CAND_W-1:0] w_cand;

      always @(posedge aclk) begin
        if (advance && in_valid && !second) begin
          pending_reg <= y_cand;
        end
      end

      ill_ste_peak_cmp #(
          .MANT_W(MANT_W),
          .EXP_Q_W(EXP_Q_W),
          .EXP_E_W(EXP_E_W),
          .CLASS_W(CLASS_W),
          .PAYLOAD_W(PAYLOAD_W),
          .TAG_W(TAG_W)
      ) u_cmp (
          .clk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .advance(advance),
          .in_valid(in_valid && second),
          .in_tag(in_tag),
          .x_legal(pending_reg[CAND_LEGAL]),
          .x_class(pending_reg[CAND_CLASS+:CLASS_W]),
          .x_lag_a(pending_reg[CAND_LAG_A+:LAG_A_W]),
          .x_lag_l(pending_reg[CAND_LAG_L+:LAG_L_W]),
          .x_mant_q(pending_reg[CAND_MANT_Q+:MANT_W]),
          .x_exp_q(pending_reg[CAND_EXP_Q+:EXP_Q_W]),
          .x_mant_e(pending_reg[CAND_MANT_E+:MANT_W]),
          .x_exp_e(pending_reg[CAND_EXP_E+:EXP_E_W]),
          .x_payload(pending_reg[PAYLOAD_W-1:0]),
          .y_legal(y_cand[CAND_LEGAL]),
          .y_class(y_cand[CAND_CLASS+:CLASS_W]),
          .y_lag_a(y_cand[CAND_LAG_A+:LAG_A_W]),
          .y_lag_l(y_cand[CAND_LAG_L+:LAG_L_W]),
          .y_mant_q(y_cand[CAND_MANT_Q+:MANT_W]),
          .y_exp_q(y_cand[CAND_EXP_Q+:EXP_Q_W]),
          .y_mant_e(y_cand[CAND_MANT_E+:MANT_W]),
          .y_exp_e(y_cand[CAND_EXP_E+:EXP_E_W]),
          .y_payload(y_cand[PAYLOAD_W-1:0]),
          .out_valid(stream_valid[level+1]),
          .out_tag(stream_tag[(level+1)*TAG_W+:TAG_W]),
          .out_near(node_near[NODE]),
          .out_x_payload(node_x_payload[NODE*PAYLOAD_W+:PAYLOAD_W]),
          .out_y_payload(node_y_payload[NODE*PAYLOAD_W+:PAYLOAD_W]),
          .resolve(node_resolve[NODE]),
          .resolve_x_greater(exact_x_greater),
          .resolve_equal(exact_equal),
          .w_legal(w_cand[CAND_LEGAL]),
          .w_class(w_cand[CAND_CLASS+:CLASS_W]),
          .w_lag_a(w_cand[CAND_LAG_A+:LAG_A_W]),
          .w_lag_l(w_cand[CAND_LAG_L+:LAG_L_W]),
          .w_mant_q(w_cand[CAND_MANT_Q+:MANT_W]),
          .w_exp_q(w_cand[CAND_EXP_Q+:EXP_Q_W]),
          .w_mant_e(w_cand[CAND_MANT_E+:MANT_W]),
          .w_exp_e(w_cand[CAND_EXP_E+:EXP_E_W]),
          .w_payload(w_cand[PAYLOAD_W-1:0])
      );

      assign stream_cand[(level+1)*CAND_W+:CAND_W] = w_cand;
    end
  endgenerate

  // Keep the running best. The comparison loop is two cycles, so its own
  // result is bypassed and groups must arrive at least two cycles apart.
  wire group_valid = stream_valid[BEAT_LEVELS];
  wire [TAG_W-1:0] group_tag = stream_tag[BEAT_LEVELS*TAG_W+:TAG_W];
  wire [CAND_W-1:0] group_cand = stream_cand[BEAT_LEVELS*CAND_W+:CAND_W];
  wire best_valid;
  wire [TAG_W-1:0] best_tag;
  wire [CAND_W-1:0] best_w;
  reg [CAND_W-1:0] best_reg;
  wire [CAND_W-1:0] best_current = best_valid ? best_w : best_reg;
  wire best_x_legal = best_current[CAND_LEGAL] && !group_tag[TAG_GROUP_FIRST];

  always @(posedge aclk) begin
    if (advance && best_valid) begin
      best_reg <= best_w;
    end
  end

  ill_ste_peak_cmp #(
      .MANT_W(MANT_W),
      .EXP_Q_W(EXP_Q_W),
      .EXP_E_W(EXP_E_W),
      .CLASS_W(CLASS_W),
      .PAYLOAD_W(PAYLOAD_W),
      .TAG_W(TAG_W)
  ) u_best_cmp (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .advance(advance),
      .in_valid(group_valid),
      .in_tag(group_tag),
      .x_legal(best_x_legal),
      .x_class(best_current[CAND_CLASS+:CLASS_W]),
      .x_lag_a(best_current[CAND_LAG_A+:LAG_A_W]),
      .x_lag_l(best_current[CAND_LAG_L+:LAG_L_W]),
      .x_mant_q(best_current[CAND_MANT_Q+:MANT_W]),
      .x_exp_q(best_current[CAND_EXP_Q+:EXP_Q_W]),
      .x_mant_e(best_current[CAND_MANT_E+:MANT_W]),
      .x_exp_e(best_current[CAND_EXP_E+:EXP_E_W]),
      .x_payload(best_current[PAYLOAD_W-1:0]),
      .y_legal(group_cand[CAND_LEGAL]),
      .y_class(group_cand[CAND_CLASS+:CLASS_W]),
      .y_lag_a(group_cand[CAND_LAG_A+:LAG_A_W]),
      .y_lag_l(group_cand[CAND_LAG_L+:LAG_L_W]),
      .y_mant_q(group_cand[CAND_MANT_Q+:MANT_W]),
      .y_exp_q(group_cand[CAND_EXP_Q+:EXP_Q_W]),
      .y_mant_e(group_cand[CAND_MANT_E+:MANT_W]),
      .y_exp_e(group_cand[CAND_EXP_E+:EXP_E_W]),
      .y_payload(group_cand[PAYLOAD_W-1:0]),
      .out_valid(best_valid),
      .out_tag(best_tag),
      .out_near(node_near[NODE_BEST]),
      .out_x_payload(node_x_payload[NODE_BEST*PAYLOAD_W+:PAYLOAD_W]),
      .out_y_payload(node_y_payload[NODE_BEST*PAYLOAD_W+:PAYLOAD_W]),
      .resolve(node_resolve[NODE_BEST]),
      .resolve_x_greater(exact_x_greater),
      .resolve_equal(exact_equal),
      .w_legal(best_w[CAND_LEGAL]),
      .w_class(best_w[CAND_CLASS+:CLASS_W]),
      .w_lag_a(best_w[CAND_LAG_A+:LAG_A_W]),
      .w_lag_l(best_w[CAND_LAG_L+:LAG_L_W]),
      .w_mant_q(best_w[CAND_MANT_Q+:MANT_W]),
      .w_exp_q(best_w[CAND_EXP_Q+:EXP_Q_W]),
      .w_mant_e(best_w[CAND_MANT_E+:MANT_W]),
      .w_exp_e(best_w[CAND_EXP_E+:EXP_E_W]),
      .w_payload(best_w[PAYLOAD_W-1:0])
  );

  // Report the best lag at the end of every row
  wire event_push = advance && best_valid && best_tag[TAG_ROW_LAST];
  wire event_ready;
  wire event_valid;
  wire event_pop;
  wire [EVENT_W-1:0] event_data;
  wire [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  wire [EVENT_W-1:0] event_push_data = {
    best_tag[TAG_GROUP_LAST],
    best_tag[TAG_ROW_LAG+:LAG_L_W],
    best_tag[TAG_SEQ+:SEQ_W],
    best_tag[TAG_KTAG+:KTAG_W],
    best_w[CAND_LEGAL],
    best_w[CAND_LAG_A+:LAG_A_W],
    best_w[CAND_LAG_L+:LAG_L_W],
    best_w[PAYLOAD_W-1:0]
  };

  ill_ste_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(event_push),
      .s_ready(event_ready),
      .s_data(event_push_data),
      .m_valid(event_valid),
      .m_ready(event_pop),
      .m_data(event_data),
      .count(event_count)
  );

  // Resolve near ties one at a time, lowest node first
  reg [NODE_W-1:0] near_pick;
  reg [NODE_W-1:0] exact_node_reg;
  integer node;

  always @(*) begin
    near_pick = {NODE_W{1'b0}};
    for (node = NODES - 1; node >= 0; node = node - 1) begin
      if (node_near[node]) begin
        near_pick = node[NODE_W-1:0];
      end
    end
  end

  localparam NODE_SLOTS = 1 << NODE_W;
  wire exact_start = freeze && exact_ready;
  wire [NODE_SLOTS*PAYLOAD_W-1:0] x_payload_slots = {
    {((NODE_SLOTS - NODES) * PAYLOAD_W) {1'b0}}, node_x_payload
  };
  wire [NODE_SLOTS*PAYLOAD_W-1:0] y_payload_slots = {
    {((NODE_SLOTS - NODES) * PAYLOAD_W) {1'b0}}, node_y_payload
  };
  wire [PAYLOAD_W-1:0] exact_x = x_payload_slots[near_pick*PAYLOAD_W+:PAYLOAD_W];
  wire [PAYLOAD_W-1:0] exact_y = y_payload_slots[near_pick*PAYLOAD_W+:PAYLOAD_W];

  always @(posedge aclk) begin
    if (exact_start) begin
      exact_node_reg <= near_pick;
    end
  end

  ill_ste_peak_exact u_exact (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(exact_start),
      .s_ready(exact_ready),
      .s_x_corr(exact_x[PAYLOAD_W-1:ACC_W]),
      .s_x_energy(exact_x[ACC_W-1:0]),
      .s_y_corr(exact_y[PAYLOAD_W-1:ACC_W]),
      .s_y_energy(exact_y[ACC_W-1:0]),
      .m_valid(exact_valid),
      .m_x_greater(exact_x_greater),
      .m_equal(exact_equal)
  );

  genvar resolve_node;
  generate
    for (resolve_node = 0; resolve_node < NODES; resolve_node = resolve_node + 1) begin : g_resolve
      assign node_resolve[resolve_node] = exact_valid && (exact_node_reg == resolve_node);
    end
  endgenerate

  // Read the neighbours and form the kernel record
  wire record_valid;
  wire record_ready;
  wire [`ILL_KERNEL_IDX_W-1:0] record_index;
  wire [`ILL_CENTRE_A_W-1:0] record_centre_a;
  wire [`ILL_CENTRE_L_W-1:0] record_centre_l;
  wire [ACC_W-1:0] record_kernel_energy;
  wire record_has_peak;
  wire [LAG_A_W-1:0] record_lag_a;
  wire [LAG_L_W-1:0] record_lag_l;
  wire [5*ACC_W-1:0] record_corr;
  wire [5*ACC_W-1:0] record_energy;
  wire record_fit_ax;
  wire record_fit_lat;
  wire record_zero;
  wire record_edge;
  wire ncc_overflow;

  ill_ste_peak_nbr #(
      .SEQ_W (SEQ_W),
      .SLOT_W(SLOT_W),
      .KTAG_W(KTAG_W)
  ) u_nbr (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_event_valid(event_valid),
      .s_event_ready(event_pop),
      .s_event_kernel_last(event_data[EVENT_KERNEL_LAST]),
      .s_event_row_lag(event_data[EVENT_ROW_LAG+:LAG_L_W]),
      .s_event_slot(event_data[EVENT_SEQ+:SLOT_W]),
      .s_event_ktag(event_data[EVENT_KTAG+:KTAG_W]),
      .s_event_legal(event_data[EVENT_LEGAL]),
      .s_event_lag_a(event_data[EVENT_LAG_A+:LAG_A_W]),
      .s_event_lag_l(event_data[EVENT_LAG_L+:LAG_L_W]),
      .s_event_corr(event_data[EVENT_CORR+:ACC_W]),
      .s_event_energy(event_data[EVENT_ENERGY+:ACC_W]),
      .s_kernel_valid(kernel_valid),
      .s_kernel_ready(kernel_pop),
      .s_kernel_data(kernel_info[KERNEL_INFO_W-1:ACC_W]),
      .s_kernel_energy(kernel_info[ACC_W-1:0]),
      .read_valid(ring_read_valid),
      .read_slot(ring_read_slot),
      .read_offset(ring_read_offset),
      .read_ktag(ring_read_ktag),
      .read_lag_l(ring_read_lag_l),
      .read_data(ring_read_data),
      .release_seq(release_seq),
      .m_record_valid(record_valid),
      .m_record_ready(record_ready),
      .m_record_index(record_index),
      .m_record_centre_a(record_centre_a),
      .m_record_centre_l(record_centre_l),
      .m_record_kernel_energy(record_kernel_energy),
      .m_record_has_peak(record_has_peak),
      .m_record_lag_a(record_lag_a),
      .m_record_lag_l(record_lag_l),
      .m_record_corr(record_corr),
      .m_record_energy(record_energy),
      .m_record_fit_ax(record_fit_ax),
      .m_record_fit_lat(record_fit_lat),
      .m_record_zero(record_zero),
      .m_record_edge(record_edge)
  );

  // Normalize the peak and its neighbours
  ill_ste_peak_ncc u_ncc (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_record_valid(record_valid),
      .s_record_ready(record_ready),
      .s_record_index(record_index),
      .s_record_centre_a(record_centre_a),
      .s_record_centre_l(record_centre_l),
      .s_record_kernel_energy(record_kernel_energy),
      .s_record_has_peak(record_has_peak),
      .s_record_lag_a(record_lag_a),
      .s_record_lag_l(record_lag_l),
      .s_record_corr(record_corr),
      .s_record_energy(record_energy),
      .s_record_fit_ax(record_fit_ax),
      .s_record_fit_lat(record_fit_lat),
      .s_record_zero(record_zero),
      .s_record_edge(record_edge),
      .m_peak_valid(m_peak_valid),
      .m_peak_ready(m_peak_ready),
      .m_peak_data(m_peak_data),
      .overflow(ncc_overflow)
  );

  // Signals for the checker, and tag bits that some nodes do not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire event_overflow = event_push && !event_ready;
  wire overflow = event_overflow || ncc_overflow;
  wire unused_taps = ^{overflow, ring_read_tag_match, kernel_count, event_count, pair_valid[1], pair_tag[2*TAG_W-1:TAG_W], best_tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
