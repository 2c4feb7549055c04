// Beamformer interpolating and weighting tap

`include "ill_pwb_defs.vh"

module ill_pwb_taps_tap (
    input wire aclk,
    input wire [`ILL_PWB_TAPS_TAP_W-1:0] tap,
    input wire [`ILL_PWB_TAPS_WINDOW_SAMPLES*`ILL_PWB_SAMPLE_W-1:0] window,
    output wire [`ILL_PWB_PRODUCT_W-1:0] product
);

  localparam SAMPLE_W = `ILL_PWB_SAMPLE_W;
  localparam FRAC_W = `ILL_PWB_FRAC_W;
  localparam WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam PRODUCT_W = `ILL_PWB_PRODUCT_W;
  localparam SELECT_W = `ILL_PWB_TAPS_SELECT_W;
  localparam TAP_W = `ILL_PWB_TAPS_TAP_W;
  localparam BLEND_W = SAMPLE_W + FRAC_W;
  localparam SPLIT_W = FRAC_W + 1;
  localparam [SPLIT_W-1:0] FRAC_ONE = 1 << FRAC_W;
  localparam signed [BLEND_W-1:0] HALF = 1 << (FRAC_W - 1);

  // Read stage
  reg [TAP_W-1:0] tap_reg;

  // Blend stage
  reg signed [SAMPLE_W-1:0] sample_reg;
  reg signed [SAMPLE_W-1:0] sample_next_reg;
  reg [FRAC_W-1:0] frac_reg;
  reg [WEIGHT_W-1:0] weight_blend_reg;

  // Weight stage
  reg signed [SAMPLE_W-1:0] interpolated_reg;
  reg [WEIGHT_W-1:0] weight_reg;

  reg signed [PRODUCT_W-1:0] product_reg;

  always @(posedge aclk) begin
    tap_reg <= tap;
  end

  // Read both samples from the window
  wire [SELECT_W-1:0] select = tap_reg[`ILL_PWB_TAPS_TAP_SELECT];
  wire [SELECT_W-1:0] select_next = select + 1'b1;
  wire [WEIGHT_W-1:0] tap_weight = tap_reg[`ILL_PWB_TAPS_TAP_WEIGHT];
  wire no_weight = ~|tap_weight;
  wire [SAMPLE_W-1:0] sample = window[select*SAMPLE_W+:SAMPLE_W];
  wire [SAMPLE_W-1:0] sample_next = window[select_next*SAMPLE_W+:SAMPLE_W];

  // Zero samples outside the recording and taps outside the aperture
  always @(posedge aclk) begin
    sample_reg <= (no_weight || tap_reg[`ILL_PWB_TAPS_TAP_OUTSIDE]) ? {SAMPLE_W{1'b0}} : sample;
    sample_next_reg <= (no_weight || tap_reg[`ILL_PWB_TAPS_TAP_OUTSIDE_NEXT]) ?
        {SAMPLE_W{1'b0}} : sample_next;
    frac_reg <= tap_reg[`ILL_PWB_TAPS_TAP_FRAC];
    weight_blend_reg <= tap_weight;
  end

  // Interpolate as one sum of two products, the same value as the
  // difference form: v(k) (64 - f) + v(k + 1) f + 32, shifted down by 6.
  // The low bits dropped by the shift are the rounded-off fraction.
  wire signed [  SPLIT_W:0] share = {1'b0, FRAC_ONE - {1'b0, frac_reg}};
  wire signed [  SPLIT_W:0] share_next = {2'b00, frac_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [BLEND_W-1:0] blend = sample_reg * share + sample_next_reg * share_next + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    interpolated_reg <= blend[FRAC_W+SAMPLE_W-1:FRAC_W];
    weight_reg <= weight_blend_reg;
  end

  // Weight the interpolated sample
  wire signed [WEIGHT_W:0] weight_signed = {1'b0, weight_reg};
  wire signed [PRODUCT_W-1:0] weighted = interpolated_reg * weight_signed;

  always @(posedge aclk) begin
    product_reg <= weighted;
  end

  assign product = product_reg;

endmodule
