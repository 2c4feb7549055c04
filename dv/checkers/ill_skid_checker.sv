// Skid buffer checker

module ill_skid_checker #(
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int CAPACITY = 2;

  logic push;
  logic pop;
  int   occupancy_reg;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Count words held
  always_ff @(posedge clk) begin
    if (!aresetn || flush) begin
      occupancy_reg <= 0;
    end else begin
      occupancy_reg <= occupancy_reg + int'(push) - int'(pop);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!aresetn);

  // Occupancy
  occupancy_in_range :
  assert property ((occupancy_reg >= 0) && (occupancy_reg <= CAPACITY))
  else $error("%m: occupancy %0d out of range", $sampled(occupancy_reg));

  valid_matches_occupancy :
  assert property (m_valid == (occupancy_reg != 0))
  else $error("%m: valid disagrees with occupancy %0d", $sampled(occupancy_reg));

  // Ready is low in the first cycle after reset
  ready_matches_occupancy :
  assert property ($past(aresetn) |-> s_ready == (occupancy_reg != CAPACITY))
  else $error("%m: ready disagrees with occupancy %0d", $sampled(occupancy_reg));

  flush_empties :
  assert property (flush |=> !m_valid)
  else $error("%m: valid after flush");

  // Output handshake
  ill_handshake_checker #(
      .DATA_W(WIDTH)
  ) u_output_handshake (
      .aclk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .valid(m_valid),
      .ready(m_ready),
      .data(m_data)
  );

  // Pass-through
  push_to_empty_output :
  assert property (push && !flush && !m_valid |=> m_valid && (m_data === $past(s_data)))
  else $error("%m: word pushed into an empty slice did not reach the output");

endmodule
