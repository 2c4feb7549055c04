// Valid and ready handshake checker

module ill_handshake_checker #(
    parameter int DATA_W = 1,
    parameter bit LATE_FLUSH = 1'b0,
    parameter bit VALID_RESET_LOW = 1'b0,
    parameter bit READY_RESET_LOW = 1'b0
) (
    input logic aclk,
    input logic aresetn,
    input logic flush,
    input logic valid,
    input logic ready,
    input logic [DATA_W-1:0] data
);

  logic stalled;
  logic released;

  // A flush in the stalled cycle may withdraw the transfer. With LATE_FLUSH a
  // flush in the cycle after it may as well.
  assign stalled  = valid && !ready && !flush;
  assign released = LATE_FLUSH && flush;

  default clocking @(posedge aclk);
  endclocking

  // Reset, checked from its first cycle
  valid_low_in_reset :
  assert property (VALID_RESET_LOW && !aresetn |-> !valid)
  else $error("%m: valid high in reset");

  ready_low_in_reset :
  assert property (READY_RESET_LOW && !aresetn |-> !ready)
  else $error("%m: ready high in reset");

  // Hold until ready
  valid_held :
  assert property (disable iff (!aresetn) stalled |=> valid || released)
  else $error("%m: valid dropped before ready");

  data_held :
  assert property (disable iff (!aresetn) stalled |=> $stable(data) || released)
  else $error("%m: data changed before ready");

endmodule
