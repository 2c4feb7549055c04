// Beamformer delay generator checker

`include "ill_pwb_defs.vh"

module ill_pwb_delay_checker (
    input logic aclk,
    input logic aresetn,
    input logic [`ILL_PWB_CFG_W-1:0] cfg,
    input logic [`ILL_PWB_APOD_W-1:0] cfg_apod,
    input logic job_flush,
    input logic s_pass_valid,
    input logic s_pass_ready,
    input logic [`ILL_PWB_PD_W-1:0] s_pass_data,
    input logic m_row_valid,
    input logic m_row_ready,
    input logic [`ILL_PWB_POS_W-1:0] m_row_base0,
    input logic [`ILL_PWB_POS_W-1:0] m_row_base1,
    input logic [`ILL_PWB_GENERATORS*`ILL_PWB_RX64_W-1:0] m_row_rx,
    input logic [`ILL_PWB_GENERATORS*`ILL_PWB_WEIGHT_W-1:0] m_row_weight,
    input logic m_row_first,
    input logic m_row_last,
    input logic m_row_half,
    input logic m_row_half_last,
    input logic m_row_lane1
);

  localparam int GENERATORS = `ILL_PWB_GENERATORS;
  localparam int RX_W = `ILL_PWB_RX64_W;
  localparam int WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam int POS_W = `ILL_PWB_POS_W;
  localparam int TX_FRAC = `ILL_PWB_TX_FRAC;
  localparam int APOD_ENTRIES = `ILL_PWB_APOD_ENTRIES;
  localparam int SLOPE_SHIFT = 10;
  localparam int ROW_W = 2 * POS_W + 5;

  logic pass_take;
  logic row_take;
  logic [ROW_W-1:0] row_fields;
  logic [GENERATORS*(RX_W+WEIGHT_W)-1:0] row_values;

  assign pass_take = s_pass_valid && s_pass_ready && !job_flush;
  assign row_take = m_row_valid && m_row_ready;
  assign row_fields = {
    m_row_base0, m_row_base1, m_row_first, m_row_last, m_row_half, m_row_half_last, m_row_lane1
  };
  assign row_values = {m_row_rx, m_row_weight};

  // Exact rounded root by its definition: r^2 - r < N <= r^2 + r. rx64 is the
  // rounded root of 16 N.
  function automatic bit root_exact(longint radicand, longint root);
    if (radicand == 0) begin
      return root == 0;
    end
    return (root * root - root < radicand) && (radicand <= root * root + root);
  endfunction

  // Weight of an offset: the table entry floor(32 |d| / a), or 0 outside
  function automatic int weight_of(longint distance, longint aperture);
    int index;
    if (distance >= aperture) begin
      return 0;
    end
    index = int'((APOD_ENTRIES * distance) / aperture);
    return int'(cfg_apod[index*WEIGHT_W+:WEIGHT_W]);
  endfunction

  // Transmit term of a lane: (tx + row rows of row_a + 2^15) >>> 16, less t0
  function automatic logic [POS_W-1:0] base_of(logic [`ILL_PWB_TX_W-1:0] tx, longint row_a,
                                               longint rows);
    longint total;
    total = longint'($signed(tx)) + rows * row_a + (longint'(1) << (TX_FRAC - 1));
    return POS_W'((total >>> TX_FRAC) - longint'(cfg[`ILL_PWB_CFG_T0]));
  endfunction

  // Passes in order, and the row of the oldest
  logic [`ILL_PWB_PD_W-1:0] pass_q[$];
  int row_index;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pass_q.delete();
      row_index <= 0;
    end else begin
      if (pass_take) begin
        pass_q.push_back(s_pass_data);
      end
      if (row_take && (pass_q.size() != 0)) begin
        if (row_index + 1 == int'(pass_q[0][`ILL_PWB_PD_ROWS])) begin
          void'(pass_q.pop_front());
          row_index <= 0;
        end else begin
          row_index <= row_index + 1;
        end
      end
    end
  end

  // Expected values of the row leaving
  logic [`ILL_PWB_PD_W-1:0] pass_now;
  longint row_now;
  longint pitch;
  longint aperture;
  int slot_errors;
  int first_bad_slot;
  longint first_bad_offset;

  always_comb begin
    longint position;
    longint offset;
    longint distance;
    longint radicand;
    longint slope_aperture;
    pass_now = (pass_q.size() != 0) ? pass_q[0] : '0;
    row_now = longint'(pass_now[`ILL_PWB_PD_ROW0]) + longint'(row_index);
    pitch = longint'(cfg[`ILL_PWB_CFG_PITCH]);
    slope_aperture = (row_now * longint'(cfg[`ILL_PWB_CFG_SLOPE])) >>> SLOPE_SHIFT;
    aperture = longint'(cfg[`ILL_PWB_CFG_AMIN16]);
    if (slope_aperture > aperture) begin
      aperture = slope_aperture;
    end
    position = longint'(pass_now[`ILL_PWB_PD_XPOS]);
    slot_errors = 0;
    first_bad_slot = -1;
    first_bad_offset = 0;
    for (int slot = 0; slot < GENERATORS; slot++) begin
      offset   = position - (longint'(slot) - 1) * pitch;
      distance = (offset < 0) ? -offset : offset;
      radicand = 16 * (64 * row_now * row_now + offset * offset);
      if (!root_exact(
              radicand, longint'(m_row_rx[slot*RX_W+:RX_W])
          ) || (int'(m_row_weight[slot*WEIGHT_W+:WEIGHT_W]) != weight_of(
              distance, aperture
          ))) begin
        slot_errors++;
        if (first_bad_slot < 0) begin
          first_bad_slot   = slot;
          first_bad_offset = offset;
        end
      end
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Quiet in reset, from its second cycle, since the first still shows the old registers
  reset_quiet :
  assert property (disable iff (1'b0) !aresetn ##1 !aresetn |-> !s_pass_ready && !m_row_valid)
  else $error("%m: pass ready or row valid while held in reset");

  // Handshakes
  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_PD_W),
      .LATE_FLUSH(1'b1)
  ) u_pass_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_pass_valid),
      .ready(s_pass_ready),
      .data(s_pass_data)
  );

  ill_handshake_checker #(
      .DATA_W(ROW_W + GENERATORS * (RX_W + WEIGHT_W))
  ) u_row_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_row_valid),
      .ready(m_row_ready),
      .data({row_fields, row_values})
  );

  // Rows follow the passes
  row_has_pass :
  assert property (m_row_valid |-> pass_q.size() != 0)
  else $error("%m: row without a pass");

  row_flags :
  assert property (m_row_valid && (pass_q.size() != 0) |->
      (m_row_first == (row_index == 0)) &&
      (m_row_last == (row_index + 1 == int'(pass_now[`ILL_PWB_PD_ROWS]))) &&
      (m_row_half == pass_now[`ILL_PWB_PD_HALF]) &&
      (m_row_half_last == pass_now[`ILL_PWB_PD_HALF_LAST]) &&
      (m_row_lane1 == pass_now[`ILL_PWB_PD_LANE1]))
  else
    $error(
        "%m: row %0d of its pass has flags first %0d last %0d half %0d half last %0d lane 1 %0d",
        row_index,
        m_row_first,
        m_row_last,
        m_row_half,
        m_row_half_last,
        m_row_lane1
    );

  // Every receive value equals rx64(n, d16), and every weight follows its index
  receive_and_weight :
  assert property (m_row_valid && (pass_q.size() != 0) |-> slot_errors == 0)
  else
    $error(
        "%m: row %0d: %0d slots wrong, first slot %0d (d16 %0d) rx %0d weight %0d",
        row_now,
        slot_errors,
        first_bad_slot,
        first_bad_offset,
        m_row_rx[first_bad_slot*RX_W+:RX_W],
        m_row_weight[first_bad_slot*WEIGHT_W+:WEIGHT_W]
    );

  // Transmit terms
  transmit_terms :
  assert property (m_row_valid && (pass_q.size() != 0) |-> (m_row_base0 == base_of(
      pass_now[`ILL_PWB_PD_TX0], longint'($signed(pass_now[`ILL_PWB_PD_ROW_A])), longint'(row_index)
  )) && (m_row_base1 == base_of(
      pass_now[`ILL_PWB_PD_TX1], longint'($signed(pass_now[`ILL_PWB_PD_ROW_A])), longint'(row_index)
  )))
  else $error("%m: row %0d: bases %0d %0d", row_now, $signed(m_row_base0), $signed(m_row_base1));

endmodule
