// Tap array bank fetch checker

module ill_pwb_taps_bank_checker (
    input logic aclk,
    input logic aresetn,
    input logic flush,
    input logic take,
    input logic issue_valid,
    input logic land_any,
    input logic rd_en
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Issue only what was granted
  issue_from_grant :
  assert property (issue_valid |-> $past(take) && !$past(flush))
  else $error("%m: read issued without a grant in the cycle before");

  // Land only what was read
  land_from_read :
  assert property (land_any |-> $past(rd_en))
  else $error("%m: word landed without a read in the cycle before");

endmodule
