// Stall copy checker

module ill_ste_stall_copy_checker (
    input logic aclk,
    input logic aresetn,
    input logic stall_next,
    input logic stall_reg
);

  // Every copy of the array stall is the registered stall_next, and low out of reset
  stall_copy_follows :
  assert property (@(posedge aclk) !$isunknown({aresetn, stall_next}) |=> (stall_reg == ($past(aresetn) ? $past(stall_next) : 1'b0)))
  else $error("%m: stall copy %0d disagrees with the stall", $sampled(stall_reg));

endmodule
