// Receive generator step bases

`include "ill_pwb_defs.vh"

module ill_pwb_delay_steps (
    input wire [`ILL_PWB_ROW_W-1:0] row,
    input wire first,
    output wire [`ILL_PWB_STEPS*`ILL_PWB_TEST_W-1:0] step_base
);

  localparam ROW_W = `ILL_PWB_ROW_W;
  localparam STEPS = `ILL_PWB_STEPS;
  localparam TEST_W = `ILL_PWB_TEST_W;
  localparam ROW_SCALE = 6;

  // Form 64 (2 n + 1) - t (t + 1), less one at a pass start
  wire [TEST_W-1:0] row_base = {
    {(TEST_W - ROW_W - ROW_SCALE - 1) {1'b0}}, row, 1'b1, {ROW_SCALE{1'b0}}
  };
  wire [TEST_W-1:0] first_wide = {{(TEST_W - 1) {1'b0}}, first};

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step_base
      localparam [TEST_W-1:0] PRODUCT = step * (step + 1);
      assign step_base[step*TEST_W+:TEST_W] = row_base - PRODUCT - first_wide;
    end
  endgenerate

endmodule
