// Receive generator probe

`include "ill_pwb_defs.vh"

module rx_gen_probe (
    input wire aclk,
    input wire load_valid,
    input wire [`ILL_PWB_RX_W-1:0] load_root,
    input wire [`ILL_PWB_RESIDUAL_W-1:0] load_residual,
    input wire advance,
    input wire step_enable,
    input wire step_init,
    input wire [`ILL_PWB_ROW_W-1:0] step_row,
    output wire [`ILL_PWB_RX64_W-1:0] rx,
    output wire [`ILL_PWB_RX_W-1:0] root,
    output wire [`ILL_PWB_RESIDUAL_W-1:0] residual,
    output wire [`ILL_PWB_STEPS*`ILL_PWB_TEST_W-1:0] tests
);

  localparam RX_W = `ILL_PWB_RX_W;
  localparam RESIDUAL_W = `ILL_PWB_RESIDUAL_W;
  localparam STEPS = `ILL_PWB_STEPS;
  localparam TEST_W = `ILL_PWB_TEST_W;

  // Form the step bases
  wire [STEPS*TEST_W-1:0] step_base;

  ill_pwb_delay_steps u_steps (
      .row(step_row),
      .first(step_init),
      .step_base(step_base)
  );

  // Load e - r, as the pass loader does
  wire [RESIDUAL_W-1:0] load_base = load_residual - {{(RESIDUAL_W - RX_W) {1'b0}}, load_root};

  // One generator with its weight path idle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ILL_PWB_WEIGHT_W-1:0] weight;
  /* verilator lint_on UNUSEDSIGNAL */

  ill_pwb_delay_gen #(
      .SLOT(0)
  ) u_gen (
      .aclk(aclk),
      .cfg_apod({`ILL_PWB_APOD_W{1'b0}}),
      .dist_valid(1'b0),
      .dist_slot({`ILL_PWB_SLOT_W{1'b0}}),
      .dist_parity(1'b0),
      .dist_value({`ILL_PWB_DIST_W{1'b0}}),
      .load_valid(load_valid),
      .load_slot({`ILL_PWB_SLOT_W{1'b0}}),
      .load_root(load_root),
      .load_base(load_base),
      .advance(advance),
      .estimate_parity(1'b0),
      .estimate_aperture({`ILL_PWB_APERTURE_W{1'b0}}),
      .estimate_recip({`ILL_PWB_RECIP_W{1'b0}}),
      .estimate_window({`ILL_PWB_WINDOWS{1'b0}}),
      .correct_aperture({`ILL_PWB_APERTURE_W{1'b0}}),
      .step_enable(step_enable),
      .step_init(step_init),
      .step_base(step_base),
      .rx(rx),
      .weight(weight)
  );

  // Expose the generator state
  assign root = u_gen.root_reg;
  assign residual = u_gen.residual_reg;
  assign tests = u_gen.tests;

endmodule
