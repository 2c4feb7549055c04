// Tap array checker

`include "ill_pwb_defs.vh"

module ill_pwb_taps_checker (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_row_valid,
    input logic s_row_ready,
    input logic [`ILL_PWB_POS_W-1:0] s_row_base0,
    input logic [`ILL_PWB_POS_W-1:0] s_row_base1,
    input logic [`ILL_PWB_GENERATORS*`ILL_PWB_RX64_W-1:0] s_row_rx,
    input logic [`ILL_PWB_GENERATORS*`ILL_PWB_WEIGHT_W-1:0] s_row_weight,
    input logic s_row_first,
    input logic s_row_last,
    input logic s_row_half,
    input logic s_row_half_last,
    input logic s_row_lane1,
    input logic [1:0] half_filled,
    input logic [1:0] half_release,
    input logic rd_half,
    input logic [`ILL_PWB_BANKS-1:0] rd_en,
    input logic m_sum_valid,
    input logic m_sum_ready,
    input logic [`ILL_PWB_LANE_SUM_W-1:0] m_sum0,
    input logic [`ILL_PWB_LANE_SUM_W-1:0] m_sum1,
    input logic m_sum_last,

    // Window stage and output queue inside the array
    input logic go,
    input logic row_last,
    input logic row_half,
    input logic row_half_last,
    input logic [`ILL_PWB_CHANNELS-1:0] fault,
    input logic queue_push,
    input logic queue_ready
);

  localparam int ROWS_HELD = 64;
  localparam int ROW_BUS_W = 2 * `ILL_PWB_POS_W +
      `ILL_PWB_GENERATORS * (`ILL_PWB_RX64_W + `ILL_PWB_WEIGHT_W) + 5;

  logic row_take;
  logic sum_take;
  logic [ROWS_HELD-1:0] last_reg;
  int write_reg;
  int read_reg;
  int outstanding_reg;
  logic [1:0] released_reg;
  logic [1:0] filled_before_reg;
  logic [1:0] release_due_reg;
  logic flushed_reg;
  logic [ROW_BUS_W-1:0] row_bus;
  logic [2*`ILL_PWB_LANE_SUM_W:0] sum_bus;

  assign row_bus = {
    s_row_base0,
    s_row_base1,
    s_row_rx,
    s_row_weight,
    s_row_first,
    s_row_last,
    s_row_half,
    s_row_half_last,
    s_row_lane1
  };
  assign sum_bus = {m_sum0, m_sum1, m_sum_last};

  assign row_take = s_row_valid && s_row_ready;
  assign sum_take = m_sum_valid && m_sum_ready;

  // Follow every row taken until its sum leaves
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      write_reg <= 0;
      read_reg <= 0;
      outstanding_reg <= 0;
    end else begin
      if (row_take) begin
        last_reg[write_reg%ROWS_HELD] <= s_row_last;
        write_reg <= write_reg + 1;
      end
      if (sum_take) begin
        read_reg <= read_reg + 1;
      end
      outstanding_reg <= outstanding_reg + int'(row_take) - int'(sum_take);
    end
  end

  // Keep the checks off in the cycle after a flush too, whose outputs still
  // change from the flush
  always_ff @(posedge aclk) begin
    flushed_reg <= job_flush;
  end

  // Note the half whose last row went in this cycle
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      release_due_reg <= 2'b00;
    end else begin
      release_due_reg <= {2{go && row_last && row_half_last}} & {row_half, !row_half};
    end
  end

  // Mark a released half until its next fill
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      released_reg <= 2'b00;
      filled_before_reg <= 2'b00;
    end else begin
      filled_before_reg <= half_filled;
      for (int half = 0; half < 2; half++) begin
        if (half_release[half]) begin
          released_reg[half] <= 1'b1;
        end else if (half_filled[half] && !filled_before_reg[half]) begin
          released_reg[half] <= 1'b0;
        end
      end
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn || job_flush || flushed_reg);

  // Handshakes hold their data until taken, except around a flush
  ill_handshake_checker #(
      .DATA_W(ROW_BUS_W),
      .LATE_FLUSH(1'b1)
  ) u_row_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush || flushed_reg),
      .valid(s_row_valid),
      .ready(s_row_ready),
      .data(row_bus)
  );

  ill_handshake_checker #(
      .DATA_W(2 * `ILL_PWB_LANE_SUM_W + 1),
      .LATE_FLUSH(1'b1)
  ) u_sum_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush || flushed_reg),
      .valid(m_sum_valid),
      .ready(m_sum_ready),
      .data(sum_bus)
  );

  sum_known :
  assert property (m_sum_valid |-> !$isunknown(sum_bus))
  else $error("tap array: a sum holds unknown bits");

  controls_known :
  assert property (!$isunknown({s_row_ready, m_sum_valid, rd_en, half_release}))
  else $error("tap array: a control output is unknown");

  // Every row gives one sum, in order
  sum_has_row :
  assert property (sum_take |-> outstanding_reg > 0)
  else $error("tap array: a sum left with no row taken for it");

  sum_last_in_order :
  assert property (sum_take && outstanding_reg > 0 |-> m_sum_last == last_reg[read_reg%ROWS_HELD])
  else $error("tap array: the last-row flag of a sum does not match its row");

  rows_bounded :
  assert property (outstanding_reg < ROWS_HELD)
  else $error("tap array: %0d rows held, more than the array can", outstanding_reg);

  // Reads only of a filled half that was not released since
  read_filled :
  assert property (|rd_en |-> half_filled[rd_half])
  else $error("tap array: read of half %0d, which is not filled", rd_half);

  read_after_release :
  assert property (|rd_en |-> !released_reg[rd_half] && !half_release[rd_half])
  else $error("tap array: read of half %0d after its release", rd_half);

  // Releases come once, from the last row of the half's last pass
  release_one :
  assert property (half_release != 2'b11)
  else $error("tap array: both halves released in one cycle");

  release_filled :
  assert property (|half_release |-> (half_filled & half_release) == half_release)
  else $error("tap array: release of a half that is not filled");

  release_from_last_row :
  assert property (half_release == release_due_reg)
  else $error("tap array: release %b, expected %b", half_release, release_due_reg);

  // An in-aperture tap always finds its sample within its window
  window_holds_taps :
  assert property (go |-> fault == '0)
  else $error("tap array: in-aperture taps of channels %h are outside their window", fault);

  // The occupancy count keeps the output queue from filling
  queue_has_room :
  assert property (queue_push |-> queue_ready)
  else $error("tap array: a sum was pushed into a full output queue");

  // A flush leaves nothing behind
  flushed :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |=> !m_sum_valid && rd_en == '0)
  else $error("tap array: sums or reads remain after a flush");

endmodule
