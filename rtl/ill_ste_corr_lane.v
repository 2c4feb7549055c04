// Correlation multiplier lane

`include "ill_ste_defs.vh"

module ill_ste_corr_lane (
    input wire aclk,
    input wire aresetn,
    input wire stall_next,
    input wire [`ILL_WORD_W-1:0] kernel_vector,
    input wire [`ILL_WORD_W-1:0] window,
    input wire accumulate,
    input wire group_first,
    output wire [`ILL_ACC_W-1:0] corr
);

  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam TAPS = `ILL_WORD_SAMPLES;
  localparam ACC_W = `ILL_ACC_W;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam QUADS = 4;
  localparam QUAD_W = PRODUCT_W + 2;
  localparam SUM_W = PRODUCT_W + 4;

  // Register the stall locally
  (* keep *) reg stall_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  reg [TAPS*PRODUCT_W-1:0] product_reg;
  reg [QUADS*QUAD_W-1:0] quad_reg;
  reg signed [SUM_W-1:0] sum_reg;
  reg signed [SUM_W-1:0] delay_reg;
  reg signed [ACC_W-1:0] acc_reg;

  genvar t;
  generate
    // Multiply
    for (t = 0; t < TAPS; t = t + 1) begin : g_tap
      wire signed [ SAMPLE_W-1:0] kernel_sample = kernel_vector[t*SAMPLE_W+:SAMPLE_W];
      wire signed [ SAMPLE_W-1:0] window_sample = window[t*SAMPLE_W+:SAMPLE_W];
      wire signed [PRODUCT_W-1:0] product = kernel_sample * window_sample;

      always @(posedge aclk) begin
        if (!stall_reg) begin
          product_reg[t*PRODUCT_W+:PRODUCT_W] <= product;
        end
      end
    end

    // Add in groups of four
    for (t = 0; t < QUADS; t = t + 1) begin : g_quad
      wire [PRODUCT_W-1:0] product0 = product_reg[(4*t)*PRODUCT_W+:PRODUCT_W];
      wire signed [QUAD_W-1:0] term0 = {{2{product0[PRODUCT_W-1]}}, product0};
      wire [PRODUCT_W-1:0] product1 = product_reg[(4*t+1)*PRODUCT_W+:PRODUCT_W];
      wire signed [QUAD_W-1:0] term1 = {{2{product1[PRODUCT_W-1]}}, product1};
      wire [PRODUCT_W-1:0] product2 = product_reg[(4*t+2)*PRODUCT_W+:PRODUCT_W];
      wire signed [QUAD_W-1:0] term2 = {{2{product2[PRODUCT_W-1]}}, product2};
      wire [PRODUCT_W-1:0] product3 = product_reg[(4*t+3)*PRODUCT_W+:PRODUCT_W];
      wire signed [QUAD_W-1:0] term3 = {{2{product3[PRODUCT_W-1]}}, product3};

      always @(posedge aclk) begin
        if (!stall_reg) begin
          quad_reg[t*QUAD_W+:QUAD_W] <= term0 + term1 + term2 + term3;
        end
      end
    end
  endgenerate

  // Finish the tree, then wait one stage for the energy lanes
  wire [QUAD_W-1:0] quad_sum0 = quad_reg[0*QUAD_W+:QUAD_W];
  wire signed [SUM_W-1:0] quad0 = {{2{quad_sum0[QUAD_W-1]}}, quad_sum0};
  wire [QUAD_W-1:0] quad_sum1 = quad_reg[1*QUAD_W+:QUAD_W];
  wire signed [SUM_W-1:0] quad1 = {{2{quad_sum1[QUAD_W-1]}}, quad_sum1};
  wire [QUAD_W-1:0] quad_sum2 = quad_reg[2*QUAD_W+:QUAD_W];
  wire signed [SUM_W-1:0] quad2 = {{2{quad_sum2[QUAD_W-1]}}, quad_sum2};
  wire [QUAD_W-1:0] quad_sum3 = quad_reg[3*QUAD_W+:QUAD_W];
  wire signed [SUM_W-1:0] quad3 = {{2{quad_sum3[QUAD_W-1]}}, quad_sum3};

  always @(posedge aclk) begin
    if (!stall_reg) begin
      sum_reg   <= quad0 + quad1 + quad2 + quad3;
      delay_reg <= sum_reg;
    end
  end

  // Accumulate
  wire signed [ACC_W-1:0] delay_wide = {{(ACC_W - SUM_W) {delay_reg[SUM_W-1]}}, delay_reg};
  wire signed [ACC_W-1:0] acc_base = group_first ? {ACC_W{1'b0}} : acc_reg;
  wire signed [ACC_W-1:0] acc_next = acc_base + delay_wide;

  always @(posedge aclk) begin
    if (!stall_reg && accumulate) begin
      acc_reg <= acc_next;
    end
  end

  assign corr = acc_next;

endmodule
