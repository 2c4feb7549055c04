// Peak unit checker

`include "ill_ste_defs.vh"

module ill_ste_peak_checker (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic s_group_valid,
    input logic s_group_ready,
    input logic s_group_first,
    input logic [`ILL_KS_W-1:0] s_group_kernel,
    input logic m_peak_valid,
    input logic m_peak_ready,
    input logic [`ILL_PK_W-1:0] m_peak_data,
    input logic freeze,
    input logic advance,
    input logic best_valid,
    input logic overflow,
    input logic ring_read_valid,
    input logic ring_read_tag_match,
    input logic exact_accept
);

  localparam int KERNELS = 16;
  localparam int HOLD_LIMIT = 16;
  localparam int BEST_LOOP = 4;
  localparam int SLOT_W = $clog2(KERNELS);

  logic group_accept;
  logic peak_pop;
  logic [`ILL_KS_W-1:0] kernel_reg[KERNELS];
  logic [SLOT_W-1:0] write_reg;
  logic [SLOT_W-1:0] read_reg;
  int count_reg;
  int freeze_cycles_reg;
  int best_gap_reg;
  logic [`ILL_KS_W-1:0] head;
  logic signed [`ILL_LAG_A_W-1:0] lag_a;
  logic signed [`ILL_LAG_L_W-1:0] lag_l;
  logic lag_inside;
  logic fit_ax;
  logic fit_lat;
  logic zero;
  logic on_edge;

  // Comparisons taken by the exact path since time zero, read by tests
  longint unsigned exact_pairs = 0;

  assign group_accept = s_group_valid && s_group_ready;
  assign peak_pop = m_peak_valid && m_peak_ready;
  assign head = kernel_reg[read_reg];
  assign lag_a = m_peak_data[`ILL_PK_LAG_A];
  assign lag_l = m_peak_data[`ILL_PK_LAG_L];
  assign fit_ax = m_peak_data[`ILL_PK_FIT_AX];
  assign fit_lat = m_peak_data[`ILL_PK_FIT_LAT];
  assign zero = m_peak_data[`ILL_PK_ZERO];
  assign on_edge = m_peak_data[`ILL_PK_EDGE];

  // Queue the sideband of every kernel taken
  always_ff @(posedge clk) begin
    if (!aresetn || flush) begin
      write_reg <= '0;
      read_reg  <= '0;
      count_reg <= 0;
    end else begin
      if (group_accept && s_group_first) begin
        kernel_reg[write_reg] <= s_group_kernel;
        write_reg <= write_reg + 1'b1;
      end
      if (peak_pop) begin
        read_reg <= read_reg + 1'b1;
      end
      count_reg <= count_reg + int'(group_accept && s_group_first) - int'(peak_pop);
    end
  end

  // Count exact comparisons, never cleared
  always_ff @(posedge clk) begin
    if (exact_accept) begin
      exact_pairs <= exact_pairs + 1;
    end
  end

  // Count frozen cycles
  always_ff @(posedge clk) begin
    if (!aresetn || flush || !freeze) begin
      freeze_cycles_reg <= 0;
    end else begin
      freeze_cycles_reg <= freeze_cycles_reg + 1;
    end
  end

  // Count search cycles since a group last met the running best
  always_ff @(posedge clk) begin
    if (!aresetn || flush) begin
      best_gap_reg <= BEST_LOOP;
    end else if (advance) begin
      if (best_valid) begin
        best_gap_reg <= 1;
      end else if (best_gap_reg < BEST_LOOP) begin
        best_gap_reg <= best_gap_reg + 1;
      end
    end
  end

  always_comb begin
    lag_inside = ($signed(lag_a) >= $signed(head[`ILL_KS_A_LO])) &&
        ($signed(lag_a) <= $signed(head[`ILL_KS_A_HI])) &&
        ($signed(lag_l) >= $signed(head[`ILL_KS_L_LO])) &&
        ($signed(lag_l) <= $signed(head[`ILL_KS_L_HI]));
  end

  default clocking @(posedge clk);
  endclocking

  // Reset
  ready_low_in_reset :
  assert property (@(posedge clk) !aresetn |-> !s_group_ready)
  else $error("%m: group ready during reset");

  default disable iff (!aresetn);

  // Output handshake
  ill_handshake_checker #(
      .DATA_W(`ILL_PK_W)
  ) u_peak_handshake (
      .aclk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .valid(m_peak_valid),
      .ready(m_peak_ready),
      .data(m_peak_data)
  );

  // Queues and the ring
  no_overflow :
  assert property (!overflow)
  else $error("%m: an internal queue was pushed while full");

  ring_row_current :
  assert property (ring_read_valid |=> ring_read_tag_match)
  else $error("%m: neighbour read from a slot holding another row");

  // Near ties and the running best
  hold_bounded :
  assert property (freeze_cycles_reg < HOLD_LIMIT)
  else $error("%m: a near-tie hold lasted %0d cycles", $sampled(freeze_cycles_reg));

  best_loop_spacing :
  assert property (advance && best_valid |-> best_gap_reg >= BEST_LOOP)
  else $error("%m: a group met the running best %0d cycles after the last one", $sampled(best_gap_reg));

  // Results
  result_in_order :
  assert property (peak_pop |-> (count_reg > 0) && (m_peak_data[`ILL_PK_INDEX] == head[`ILL_KS_INDEX]) &&
      (m_peak_data[`ILL_PK_CENTRE_A] == head[`ILL_KS_CENTRE_A]) && (m_peak_data[`ILL_PK_CENTRE_L] == head[`ILL_KS_CENTRE_L]))
  else $error("%m: result for kernel %0d out of order", $sampled(m_peak_data[`ILL_PK_INDEX]));

  empty_at_centre :
  assert property (peak_pop && head[`ILL_KS_EMPTY] |-> on_edge && !fit_ax && !fit_lat && (lag_a == 0) && (lag_l == 0) &&
      (m_peak_data[`ILL_PK_NCC] == 0))
  else
    $error("%m: empty kernel %0d not reported at its centre", $sampled(m_peak_data[`ILL_PK_INDEX]));

  lag_legal :
  assert property (peak_pop && !head[`ILL_KS_EMPTY] && !zero |-> lag_inside)
  else
    $error("%m: peak lag (%0d, %0d) outside the legal rectangle", $sampled(lag_a), $sampled(lag_l));

  zero_energy_result :
  assert property (m_peak_valid && zero |-> !fit_ax && !fit_lat && (lag_a == 0) && (lag_l == 0) && (m_peak_data[`ILL_PK_NCC] == 0))
  else $error("%m: zero-energy result with a peak or fit");

  edge_flag :
  assert property (m_peak_valid && !zero |-> (on_edge == !(fit_ax && fit_lat)))
  else $error("%m: edge flag disagrees with the fit flags");

  zero_not_edge :
  assert property (peak_pop && zero && !head[`ILL_KS_EMPTY] |-> !on_edge)
  else $error("%m: zero-energy kernel flagged as an edge");

  unused_neighbours_zero :
  assert property (m_peak_valid |-> (fit_ax || ((m_peak_data[`ILL_PK_AX_MINUS] == 0) && (m_peak_data[`ILL_PK_AX_PLUS] == 0))) &&
      (fit_lat || ((m_peak_data[`ILL_PK_LAT_MINUS] == 0) && (m_peak_data[`ILL_PK_LAT_PLUS] == 0))))
  else $error("%m: NCC reported for a neighbour that is not read");

  edge_axis_not_fitted :
  assert property (peak_pop && !zero && !head[`ILL_KS_EMPTY] |-> (fit_ax == (($signed(
      lag_a
  ) != $signed(
      head[`ILL_KS_A_LO]
  )) && ($signed(
      lag_a
  ) != $signed(
      head[`ILL_KS_A_HI]
  )))) && (fit_lat == (($signed(
      lag_l
  ) != $signed(
      head[`ILL_KS_L_LO]
  )) && ($signed(
      lag_l
  ) != $signed(
      head[`ILL_KS_L_HI]
  )))))
  else $error("%m: fit flags disagree with the peak's place in the legal rectangle");

endmodule
