// Tap array sample window checker

module ill_pwb_taps_window_checker #(
    parameter int ROLES = 3
) (
    input logic aclk,
    input logic aresetn,
    input logic flush,
    input logic [ROLES-1:0] have,
    input logic [ROLES-1:0] asked
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Start empty after a reset or a flush
  empty_after_flush :
  assert property ($past(!aresetn || flush) |-> (have == '0) && (asked == '0))
  else $error("%m: window holds or awaits a word after a reset or flush");

endmodule
