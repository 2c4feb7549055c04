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
  localparam TREE_NODES = 3 + BEAT_LEVELS;
  localparam NODES = TREE_NODES + 1;
  localparam NODE_W = 3;

  // Admit a group at most once per running-best loop
  localparam GROUP_CYCLES = 4;
  localparam GAP_W = 2;
  localparam GAP_LAST_VALUE = GROUP_CYCLES - 1;
  localparam [GAP_W-1:0] GAP_LAST = GAP_LAST_VALUE[GAP_W-1:0];

  // Normalize stages
  localparam PREP_STAGES = 4;

  // Candidate fields
  // Keep 32-bit mantissas. Scores of envelope data often differ by 2^-17 or
  // less near the peak, and a narrower rounded compare sends most of those
  // pairs to the exact comparison.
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
  localparam CAND_INEXACT = CAND_LEGAL + 1;
  localparam CAND_W = CAND_INEXACT + 1;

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
  reg [GAP_W-1:0] gap_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [KTAG_W-1:0] ktag_reg;

  // Normalize stages
  reg [PREP_STAGES-1:0] front_valid_reg;
  reg [PREP_STAGES*TAG_W-1:0] front_tag_reg;
  reg [PREP_STAGES-1:0] front_row_first_reg;
  reg [PREP_STAGES*QUAD_W-1:0] front_quad_reg;
  wire last_valid = front_valid_reg[PREP_STAGES-1];
  wire [TAG_W-1:0] last_tag = front_tag_reg[(PREP_STAGES-1)*TAG_W+:TAG_W];
  wire last_row_first = front_row_first_reg[PREP_STAGES-1];
  wire [QUAD_W-1:0] last_quad = front_quad_reg[(PREP_STAGES-1)*QUAD_W+:QUAD_W];

  wire kernel_ready;
  wire [SEQ_W-1:0] release_seq;
  wire [NODES-1:0] node_near;
  wire [NODES*PAYLOAD_W-1:0] node_x_payload;
  wire [NODES*PAYLOAD_W-1:0] node_y_payload;
  wire [NODES-1:0] node_resolve;
  wire exact_x_greater;
  wire exact_equal;
  wire exact_start;

  // Hold the search while near ties are resolved exactly
  wire freeze = |node_near;
  wire advance = !freeze;

  // Hold the normalize stages while the slot of the row four back is still needed
  wire [SEQ_W-1:0] rows_open = last_tag[TAG_SEQ+:SEQ_W] - release_seq;
  wire front_hold = last_valid && last_row_first && (rows_open > ROWS_OPEN_MAX);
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
  wire beat_first = (beat_reg == {BEAT_W{1'b0}});
  wire issue = in_valid_reg && front_move && (!beat_first || (gap_reg == {GAP_W{1'b0}}));
  wire row_first = beat_first && (row_start_reg || group_first);
  wire kernel_start = beat_first && group_first;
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
      gap_reg <= {GAP_W{1'b0}};
      seq_reg <= {SEQ_W{1'b1}};
      ktag_reg <= {KTAG_W{1'b1}};
    end else if (front_move) begin
      if (issue && beat_first) begin
        gap_reg <= GAP_LAST;
      end else if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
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
      front_valid_reg <= {PREP_STAGES{1'b0}};
    end else if (front_move) begin
      front_valid_reg <= {front_valid_reg[PREP_STAGES-2:0], issue};
    end
  end

  always @(posedge aclk) begin
    if (front_move) begin
      front_tag_reg <= {front_tag_reg[(PREP_STAGES-1)*TAG_W-1:0], issue_tag};
      front_row_first_reg <= {front_row_first_reg[PREP_STAGES-2:0], row_first};
      front_quad_reg <= {front_quad_reg[(PREP_STAGES-1)*QUAD_W-1:0], issue_quad};
    end
  end

  // Keep the kernel sideband and energy for the neighbour reader
  wire kernel_valid;
  wire kernel_pop;
  wire [KERNEL_INFO_W-1:0] kernel_info;
  wire [$clog2(KERNEL_DEPTH+1)-1:0] kernel_count;

  ill_fifo #(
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

  // Reduce each group's lags to one winner
  wire [BEAT_LANES*PAYLOAD_W-1:0] lane_payload;
  wire group_valid;
  wire [TAG_W-1:0] group_tag;
  wire [CAND_W-1:0] group_cand;
  wire [BEAT_LANES-1:0] beat_legal = beat_mask & {BEAT_LANES{!group_empty}};
  wire [LAG_A_W-1:0] beat_lag_a = group_lag_a + {{(LAG_A_W - BEAT_W - 2) {1'b0}}, beat_reg, 2'b00};

  ill_ste_peak_tree #(
      .MANT_W(MANT_W),
      .EXP_Q_W(EXP_Q_W),
      .EXP_E_W(EXP_E_W),
      .CLASS_W(CLASS_W),
      .TAG_W(TAG_W),
      .TAG_BEAT(TAG_BEAT),
      .CAND_W(CAND_W),
      .BEAT_LANES(BEAT_LANES),
      .BEAT_LEVELS(BEAT_LEVELS),
      .NODES(TREE_NODES)
  ) u_tree (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .advance(advance),
      .front_move(front_move),
      .beat_legal(beat_legal),
      .beat_corr(beat_corr),
      .beat_energy(beat_energy),
      .beat_lag_a(beat_lag_a),
      .beat_lag_l(group_lag_l),
      .in_valid(last_valid && !front_hold),
      .in_tag(last_tag),
      .lane_payload(lane_payload),
      .m_group_valid(group_valid),
      .m_group_tag(group_tag),
      .m_group_cand(group_cand),
      .node_near(node_near[TREE_NODES-1:0]),
      .node_x_payload(node_x_payload[TREE_NODES*PAYLOAD_W-1:0]),
      .node_y_payload(node_y_payload[TREE_NODES*PAYLOAD_W-1:0]),
      .node_resolve(node_resolve[TREE_NODES-1:0]),
      .resolve_x_greater(exact_x_greater),
      .resolve_equal(exact_equal)
  );

  // Store the beat in the ring
  wire [2*ACC_W-1:0] ring_read_data;
  wire ring_read_valid;
  wire [SLOT_W-1:0] ring_read_slot;
  wire [LAG_A_W-1:0] ring_read_offset;
  wire [KTAG_W-1:0] ring_read_ktag;
  wire [LAG_L_W-1:0] ring_read_lag_l;
  wire ring_read_tag_match;

  ill_ste_peak_ring #(
      .SLOT_W(SLOT_W),
      .KTAG_W(KTAG_W)
  ) u_ring (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .write_valid(last_valid && front_move),
      .write_row_first(last_row_first),
      .write_slot(last_tag[TAG_SEQ+:SLOT_W]),
      .write_quad(last_quad),
      .write_ktag(last_tag[TAG_KTAG+:KTAG_W]),
      .write_lag_l(last_tag[TAG_ROW_LAG+:LAG_L_W]),
      .write_data(lane_payload),
      .read_valid(ring_read_valid),
      .read_slot(ring_read_slot),
      .read_offset(ring_read_offset),
      .read_ktag(ring_read_ktag),
      .read_lag_l(ring_read_lag_l),
      .read_data(ring_read_data),
      .read_tag_match(ring_read_tag_match)
  );

  // Keep the running best, once per group
  wire best_valid;
  wire [TAG_W-1:0] best_tag;
  wire [CAND_W-1:0] best_w;

  ill_ste_peak_best #(
      .MANT_W(MANT_W),
      .EXP_Q_W(EXP_Q_W),
      .EXP_E_W(EXP_E_W),
      .CLASS_W(CLASS_W),
      .TAG_W(TAG_W),
      .TAG_GROUP_FIRST(TAG_GROUP_FIRST),
      .CAND_W(CAND_W)
  ) u_best (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .advance(advance),
      .s_group_valid(group_valid),
      .s_group_tag(group_tag),
      .s_group_cand(group_cand),
      .m_best_valid(best_valid),
      .m_best_tag(best_tag),
      .m_best_cand(best_w),
      .near(node_near[NODES-1]),
      .near_x_payload(node_x_payload[(NODES-1)*PAYLOAD_W+:PAYLOAD_W]),
      .near_y_payload(node_y_payload[(NODES-1)*PAYLOAD_W+:PAYLOAD_W]),
      .resolve(node_resolve[NODES-1]),
      .resolve_x_greater(exact_x_greater),
      .resolve_equal(exact_equal)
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

  ill_fifo #(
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

  // Resolve near ties exactly, those of one cycle back to back
  ill_ste_peak_exact #(
      .NODES (NODES),
      .NODE_W(NODE_W)
  ) u_exact (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .node_near(node_near),
      .node_x_payload(node_x_payload),
      .node_y_payload(node_y_payload),
      .node_resolve(node_resolve),
      .resolve_x_greater(exact_x_greater),
      .resolve_equal(exact_equal),
      .accept(exact_start)
  );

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
  wire unused_taps = ^{overflow, ring_read_tag_match, kernel_count, event_count, exact_start, best_tag, best_w[CAND_W-1:CAND_LEGAL+1],
                       best_w[CAND_LAG_L-1:PAYLOAD_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
