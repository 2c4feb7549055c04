// Receive path probe

`include "ill_pwb_defs.vh"

module rx_probe (
    input wire aclk,
    input wire aresetn,

    // Generator stepped from row 0, loaded by the harness
    input wire step_load_valid,
    input wire [`ILL_PWB_RX_W-1:0] step_load_root,
    input wire [`ILL_PWB_RESIDUAL_W-1:0] step_load_residual,
    input wire step_advance,
    input wire step_enable,
    input wire step_init,
    input wire [`ILL_PWB_ROW_W-1:0] step_row,
    output wire [`ILL_PWB_RX64_W-1:0] step_rx,
    output wire [`ILL_PWB_RX_W-1:0] step_root,
    output wire [`ILL_PWB_RESIDUAL_W-1:0] step_residual,
    output wire [`ILL_PWB_STEPS*`ILL_PWB_TEST_W-1:0] step_tests,

    // Square root
    input wire radicand_valid,
    input wire [`ILL_PWB_RADICAND_W-1:0] radicand,
    input wire [`ILL_PWB_SLOT_W-1:0] radicand_tag,
    output wire root_valid,
    output wire [`ILL_PWB_RX_W-1:0] root_value,
    output wire [`ILL_PWB_RESIDUAL_W-1:0] root_residual,
    output wire [`ILL_PWB_SLOT_W-1:0] root_tag,

    // Generator started at every row, loaded by the square root
    input wire start_advance,
    input wire start_enable,
    input wire start_init,
    input wire [`ILL_PWB_ROW_W-1:0] start_row,
    output wire [`ILL_PWB_RX64_W-1:0] start_rx,
    output wire [`ILL_PWB_RX_W-1:0] start_root,
    output wire [`ILL_PWB_RESIDUAL_W-1:0] start_residual,
    output wire [`ILL_PWB_STEPS*`ILL_PWB_TEST_W-1:0] start_tests
);

  rx_gen_probe u_step (
      .aclk(aclk),
      .load_valid(step_load_valid),
      .load_root(step_load_root),
      .load_residual(step_load_residual),
      .advance(step_advance),
      .step_enable(step_enable),
      .step_init(step_init),
      .step_row(step_row),
      .rx(step_rx),
      .root(step_root),
      .residual(step_residual),
      .tests(step_tests)
  );

  ill_pwb_isqrt #(
      .TAG_W(`ILL_PWB_SLOT_W)
  ) u_isqrt (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_valid(radicand_valid),
      .s_radicand(radicand),
      .s_tag(radicand_tag),
      .m_valid(root_valid),
      .m_root(root_value),
      .m_residual(root_residual),
      .m_tag(root_tag)
  );

  rx_gen_probe u_start (
      .aclk(aclk),
      .load_valid(root_valid),
      .load_root(root_value),
      .load_residual(root_residual),
      .advance(start_advance),
      .step_enable(start_enable),
      .step_init(start_init),
      .step_row(start_row),
      .rx(start_rx),
      .root(start_root),
      .residual(start_residual),
      .tests(start_tests)
  );

endmodule
