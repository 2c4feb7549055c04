// Reciprocal square root and NCC

`include "ill_ste_defs.vh"

module ill_ste_rsqrt #(
    parameter TAG_W = 3
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    input wire [`ILL_ACC_W-1:0] s_corr,
    input wire [`ILL_ACC_W-1:0] s_kernel_energy,
    input wire [`ILL_ACC_W-1:0] s_energy,
    input wire [TAG_W-1:0] s_tag,
    output wire m_valid,
    output wire [`ILL_NCC_W-1:0] m_ncc,
    output wire [TAG_W-1:0] m_tag
);

  `include "ill_ste_rsqrt_table.vh"

  localparam ACC_W = `ILL_ACC_W;
  localparam LIMB_W = 16;
  localparam PP_W = 2 * LIMB_W;
  localparam P_W = 2 * ACC_W;
  localparam HALF_W = ACC_W;
  localparam Q_W = 7;
  localparam SHIFT_W = 6;
  localparam M_W = `ILL_RSQRT_M_W;
  localparam Y_W = `ILL_RSQRT_Y_W;
  localparam Y_FRAC = `ILL_RSQRT_Y_FRAC;
  localparam INDEX_W = `ILL_RSQRT_INDEX_W;
  localparam STEPS = `ILL_RSQRT_STEPS;
  localparam NCC_W = `ILL_NCC_W;

  // Newton terms, one bit wider than any value they reach
  localparam T_W = Y_W + 1;
  localparam SQUARE_W = 2 * Y_W;
  localparam SCALE_W = M_W + T_W;
  localparam UPDATE_W = Y_W + T_W;
  localparam [T_W-1:0] THREE = 3 << Y_FRAC;

  // Final product C * y, signed
  localparam X_W = ACC_W + Y_W;
  localparam X_HALF_W = X_W / 2;
  localparam Z_W = NCC_W + 2;
  localparam [Q_W-1:0] P_BITS = P_W;
  localparam [Q_W-1:0] P_LAST = P_W - 1;

  // The result is rounded by shifting s - 1 = q / 2 + 6 places, then one more
  localparam [SHIFT_W-1:0] SHIFT_BASE = 6;

  // Stage numbers
  localparam NORM_STAGE = 6;
  localparam NEWTON_STAGES = 7;
  localparam NEWTON_FIRST = NORM_STAGE + 2;
  localparam FINAL_FIRST = NEWTON_FIRST + NEWTON_STAGES * STEPS;
  localparam FINAL_Y = FINAL_FIRST - 1;
  localparam STAGES = FINAL_FIRST + 7;
  localparam SHIFT_STAGE = STAGES - 2;

  // Count leading zeros of the energy product
  function [Q_W-1:0] leading_zeros;
    input [P_W-1:0] value;
    integer bit_index;
    begin
      leading_zeros = P_BITS;
      for (bit_index = 0; bit_index < P_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = P_LAST - bit_index[Q_W-1:0];
        end
      end
    end
  endfunction

  // Register the operands, so the energy multipliers start from flops
  reg in_valid_reg;
  reg [ACC_W-1:0] in_corr_reg;
  reg [ACC_W-1:0] in_kernel_energy_reg;
  reg [ACC_W-1:0] in_energy_reg;
  reg [TAG_W-1:0] in_tag_reg;

  always @(posedge clk) begin
    if (!aresetn || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_corr_reg <= s_corr;
    in_kernel_energy_reg <= s_kernel_energy;
    in_energy_reg <= s_energy;
    in_tag_reg <= s_tag;
  end

  // Valid bits, zero flags, tags and C move down one shift register
  reg [STAGES-1:0] valid_reg;
  reg [STAGES-1:0] zero_reg;
  reg [TAG_W-1:0] tag_reg[0:STAGES-1];
  reg [ACC_W-1:0] corr_reg[0:FINAL_Y];
  integer stage;

  always @(posedge clk) begin
    if (!aresetn || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid_reg};
    end
  end

  always @(posedge clk) begin
    zero_reg <= {
      zero_reg[STAGES-2:0],
      (in_kernel_energy_reg == {ACC_W{1'b0}}) || (in_energy_reg == {ACC_W{1'b0}})
    };
    tag_reg[0] <= in_tag_reg;
    corr_reg[0] <= in_corr_reg;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
    for (stage = 1; stage <= FINAL_Y; stage = stage + 1) begin
      corr_reg[stage] <= corr_reg[stage-1];
    end
  end

  // Energy product partial products
  reg [PP_W-1:0] pp_reg[0:8];
  integer row;
  integer column;

  always @(posedge clk) begin
    for (row = 0; row < 3; row = row + 1) begin
      for (column = 0; column < 3; column = column + 1) begin
        pp_reg[3*row+column] <=
            in_kernel_energy_reg[row*LIMB_W+:LIMB_W] * in_energy_reg[column*LIMB_W+:LIMB_W];
      end
    end
  end

  // Sum the partial products by column
  reg [PP_W-1:0] col0_reg;
  reg [  PP_W:0] col1_reg;
  reg [PP_W+1:0] col2_reg;
  reg [  PP_W:0] col3_reg;
  reg [PP_W-1:0] col4_reg;

  always @(posedge clk) begin
    col0_reg <= pp_reg[0];
    col1_reg <= {1'b0, pp_reg[1]} + {1'b0, pp_reg[3]};
    col2_reg <= {2'b00, pp_reg[2]} + {2'b00, pp_reg[4]} + {2'b00, pp_reg[6]};
    col3_reg <= {1'b0, pp_reg[5]} + {1'b0, pp_reg[7]};
    col4_reg <= pp_reg[8];
  end

  // Merge even and odd columns
  reg [P_W-1:0] even_reg;
  reg [P_W-1:0] odd_reg;

  always @(posedge clk) begin
    even_reg <= {
      col4_reg + {{(PP_W - 2) {1'b0}}, col2_reg[PP_W+1:PP_W]}, col2_reg[PP_W-1:0], col0_reg
    };
    odd_reg <= {
      {(P_W - 3 * LIMB_W - PP_W - 2) {1'b0}},
      {1'b0, col3_reg} + {{(PP_W + 1) {1'b0}}, col1_reg[PP_W]},
      col1_reg[PP_W-1:0],
      {LIMB_W{1'b0}}
    };
  end

  // Add the low halves
  reg [  HALF_W:0] low_reg;
  reg [HALF_W-1:0] even_high_reg;
  reg [HALF_W-1:0] odd_high_reg;

  always @(posedge clk) begin
    low_reg <= {1'b0, even_reg[HALF_W-1:0]} + {1'b0, odd_reg[HALF_W-1:0]};
    even_high_reg <= even_reg[P_W-1:HALF_W];
    odd_high_reg <= odd_reg[P_W-1:HALF_W];
  end

  // Add the high halves
  reg [P_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {
      even_high_reg + odd_high_reg + {{(HALF_W - 1) {1'b0}}, low_reg[HALF_W]}, low_reg[HALF_W-1:0]
    };
  end

  // Round the bit length up to even
  reg  [Q_W-1:0] length_q_reg;
  reg  [P_W-1:0] product_held_reg;
  wire [Q_W-1:0] bit_length = P_BITS - leading_zeros(product_reg);

  always @(posedge clk) begin
    length_q_reg <= bit_length + {{(Q_W - 1) {1'b0}}, bit_length[0]};
    product_held_reg <= product_reg;
  end

  // Normalize to a 24-bit mantissa
  reg [M_W-1:0] mant_reg[NORM_STAGE:FINAL_Y];
  reg [SHIFT_W-1:0] shift_reg[NORM_STAGE:SHIFT_STAGE-1];
  // Only the low bits of the scaled product form M.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_W+M_W-1:0] product_scaled = {product_held_reg, {M_W{1'b0}}} >> length_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    mant_reg[NORM_STAGE]  <= product_scaled[M_W-1:0];
    shift_reg[NORM_STAGE] <= length_q_reg[Q_W-1:1] + SHIFT_BASE;
    for (stage = NORM_STAGE + 1; stage <= FINAL_Y; stage = stage + 1) begin
      mant_reg[stage] <= mant_reg[stage-1];
    end
    for (stage = NORM_STAGE + 1; stage < SHIFT_STAGE; stage = stage + 1) begin
      shift_reg[stage] <= shift_reg[stage-1];
    end
  end

  // Look up the seed, with the unused low indices padded
  localparam TABLE_INDICES = 1 << INDEX_W;
  reg [Y_W-1:0] seed_reg;
  wire [INDEX_W-1:0] seed_index = mant_reg[NORM_STAGE][M_W-1-:INDEX_W];
  wire [TABLE_INDICES*Y_W-1:0] seed_table = {RSQRT_TABLE, {(RSQRT_TABLE_FIRST * Y_W) {1'b0}}};

  always @(posedge clk) begin
    seed_reg <= seed_table[seed_index*Y_W+:Y_W];
  end

  // Refine the seed
  wire [Y_W-1:0] newton_y[0:STEPS];

  assign newton_y[0] = seed_reg;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_newton
      localparam BASE = NEWTON_FIRST + NEWTON_STAGES * step;
      reg [Y_W-1:0] y_reg[0:4];
      reg [PP_W-1:0] square_low_reg;
      reg [Y_W-1:0] square_mid_reg;
      reg [2*(Y_W-LIMB_W)-1:0] square_high_reg;
      reg [T_W-1:0] t1_reg;
      reg [PP_W-1:0] scale_pp_reg[0:3];
      reg [T_W-1:0] t2_reg;
      reg [T_W-1:0] t3_reg;
      reg [PP_W-1:0] update_pp_reg[0:3];
      reg [Y_W-1:0] y_next_reg;
      wire [Y_W-1:0] y_in = newton_y[step];

      // Every Newton product is truncated, so its low bits are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SQUARE_W-1:0] square_sum = {{(SQUARE_W - PP_W) {1'b0}}, square_low_reg} +
          {{(SQUARE_W - Y_W - LIMB_W - 1) {1'b0}}, square_mid_reg, {(LIMB_W + 1) {1'b0}}} +
          {square_high_reg, {(2 * LIMB_W) {1'b0}}};
      wire [SCALE_W-1:0] scale_sum = {{(SCALE_W - PP_W) {1'b0}}, scale_pp_reg[0]} +
          {{(SCALE_W - PP_W - LIMB_W) {1'b0}}, scale_pp_reg[1], {LIMB_W{1'b0}}} +
          {{(SCALE_W - PP_W - LIMB_W) {1'b0}}, scale_pp_reg[2], {LIMB_W{1'b0}}} +
          {scale_pp_reg[3][SCALE_W-2*LIMB_W-1:0], {(2 * LIMB_W) {1'b0}}};
      wire [UPDATE_W-1:0] update_sum = {{(UPDATE_W - PP_W) {1'b0}}, update_pp_reg[0]} +
          {{(UPDATE_W - PP_W - LIMB_W) {1'b0}}, update_pp_reg[1], {LIMB_W{1'b0}}} +
          {{(UPDATE_W - PP_W - LIMB_W) {1'b0}}, update_pp_reg[2], {LIMB_W{1'b0}}} +
          {update_pp_reg[3][UPDATE_W-2*LIMB_W-1:0], {(2 * LIMB_W) {1'b0}}};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [M_W-1:0] mant_scale = mant_reg[BASE+1];
      wire [T_W-1:0] y_update = {1'b0, y_reg[4]};

      // Square y
      always @(posedge clk) begin
        y_reg[0] <= y_in;
        square_low_reg <= y_in[LIMB_W-1:0] * y_in[LIMB_W-1:0];
        square_mid_reg <= y_in[LIMB_W-1:0] * y_in[Y_W-1:LIMB_W];
        square_high_reg <= y_in[Y_W-1:LIMB_W] * y_in[Y_W-1:LIMB_W];
      end

      // Truncate the square
      always @(posedge clk) begin
        y_reg[1] <= y_reg[0];
        t1_reg   <= square_sum[Y_FRAC+T_W-1:Y_FRAC];
      end

      // Scale by M
      always @(posedge clk) begin
        y_reg[2] <= y_reg[1];
        scale_pp_reg[0] <= mant_scale[LIMB_W-1:0] * t1_reg[LIMB_W-1:0];
        scale_pp_reg[1] <= mant_scale[LIMB_W-1:0] * t1_reg[T_W-1:LIMB_W];
        scale_pp_reg[2] <= mant_scale[M_W-1:LIMB_W] * t1_reg[LIMB_W-1:0];
        scale_pp_reg[3] <= mant_scale[M_W-1:LIMB_W] * t1_reg[T_W-1:LIMB_W];
      end

      always @(posedge clk) begin
        y_reg[3] <= y_reg[2];
        t2_reg   <= scale_sum[M_W+T_W-1:M_W];
      end

      // Form the correction
      always @(posedge clk) begin
        y_reg[4] <= y_reg[3];
        t3_reg   <= THREE - t2_reg;
      end

      // Apply the correction
      always @(posedge clk) begin
        update_pp_reg[0] <= y_update[LIMB_W-1:0] * t3_reg[LIMB_W-1:0];
        update_pp_reg[1] <= y_update[LIMB_W-1:0] * t3_reg[T_W-1:LIMB_W];
        update_pp_reg[2] <= y_update[T_W-1:LIMB_W] * t3_reg[LIMB_W-1:0];
        update_pp_reg[3] <= y_update[T_W-1:LIMB_W] * t3_reg[T_W-1:LIMB_W];
      end

      always @(posedge clk) begin
        y_next_reg <= update_sum[Y_FRAC+1+Y_W-1:Y_FRAC+1];
      end

      assign newton_y[step+1] = y_next_reg;
    end
  endgenerate

  // Multiply C by y in signed partial products
  wire [ACC_W-1:0] final_corr = corr_reg[FINAL_Y];
  wire [Y_W-1:0] final_y = newton_y[STEPS];
  reg [PP_W-1:0] c0y0_reg;
  reg [PP_W-1:0] c0y1_reg;
  reg [PP_W-1:0] c1y0_reg;
  reg [PP_W-1:0] c1y1_reg;
  reg signed [PP_W:0] c2y0_reg;
  reg signed [X_W-3*LIMB_W-1:0] c2y1_reg;

  always @(posedge clk) begin
    c0y0_reg <= final_corr[LIMB_W-1:0] * final_y[LIMB_W-1:0];
    c0y1_reg <= final_corr[LIMB_W-1:0] * final_y[Y_W-1:LIMB_W];
    c1y0_reg <= final_corr[2*LIMB_W-1:LIMB_W] * final_y[LIMB_W-1:0];
    c1y1_reg <= final_corr[2*LIMB_W-1:LIMB_W] * final_y[Y_W-1:LIMB_W];
    c2y0_reg <= $signed(final_corr[ACC_W-1:2*LIMB_W]) * $signed({1'b0, final_y[LIMB_W-1:0]});
    c2y1_reg <= $signed(final_corr[ACC_W-1:2*LIMB_W]) * $signed({1'b0, final_y[Y_W-1:LIMB_W]});
  end

  // Sum the columns
  reg [PP_W-1:0] x_col0_reg;
  reg [PP_W:0] x_col1_reg;
  reg signed [PP_W+1:0] x_col2_reg;
  reg signed [X_W-3*LIMB_W-1:0] x_col3_reg;

  always @(posedge clk) begin
    x_col0_reg <= c0y0_reg;
    x_col1_reg <= {1'b0, c0y1_reg} + {1'b0, c1y0_reg};
    x_col2_reg <= $signed({2'b00, c1y1_reg}) + c2y0_reg;
    x_col3_reg <= c2y1_reg;
  end

  // Merge even and odd columns
  reg [X_W-1:0] x_even_reg;
  reg [X_W-1:0] x_odd_reg;
  localparam EVEN_HIGH_W = X_W - PP_W;
  localparam ODD_HIGH_W = X_W - 3 * LIMB_W;
  wire [EVEN_HIGH_W-1:0] col2_extended = {
    {(EVEN_HIGH_W - PP_W - 2) {x_col2_reg[PP_W+1]}}, x_col2_reg
  };
  wire [ODD_HIGH_W-1:0] col3_extended = x_col3_reg;
  wire [ODD_HIGH_W-1:0] col1_carry = {{(ODD_HIGH_W - 1) {1'b0}}, x_col1_reg[PP_W]};

  always @(posedge clk) begin
    x_even_reg <= {col2_extended, x_col0_reg};
    x_odd_reg  <= {col3_extended + col1_carry, x_col1_reg[PP_W-1:0], {LIMB_W{1'b0}}};
  end

  // Add the low halves
  reg [  X_HALF_W:0] x_low_reg;
  reg [X_HALF_W-1:0] x_even_high_reg;
  reg [X_HALF_W-1:0] x_odd_high_reg;

  always @(posedge clk) begin
    x_low_reg <= {1'b0, x_even_reg[X_HALF_W-1:0]} + {1'b0, x_odd_reg[X_HALF_W-1:0]};
    x_even_high_reg <= x_even_reg[X_W-1:X_HALF_W];
    x_odd_high_reg <= x_odd_reg[X_W-1:X_HALF_W];
  end

  // Add the high halves
  reg signed [X_W-1:0] x_reg;

  always @(posedge clk) begin
    x_reg <= {
      x_even_high_reg + x_odd_high_reg + {{(X_HALF_W - 1) {1'b0}}, x_low_reg[X_HALF_W]},
      x_low_reg[X_HALF_W-1:0]
    };
  end

  // Shift by s - 1 and clamp, so one more halving rounds
  reg signed [Z_W-1:0] z_reg;
  wire signed [X_W-1:0] x_shifted = x_reg >>> shift_reg[SHIFT_STAGE-1];
  wire x_above = !x_shifted[X_W-1] && (x_shifted[X_W-2:Z_W-1] != {(X_W - Z_W) {1'b0}});
  wire x_below = x_shifted[X_W-1] && (x_shifted[X_W-2:Z_W-1] != {(X_W - Z_W) {1'b1}});

  always @(posedge clk) begin
    if (x_above) begin
      z_reg <= {1'b0, {(Z_W - 1) {1'b1}}};
    end else if (x_below) begin
      z_reg <= {1'b1, {(Z_W - 1) {1'b0}}};
    end else begin
      z_reg <= x_shifted[Z_W-1:0];
    end
  end

  // Round and saturate to Q1.15
  reg [NCC_W-1:0] ncc_reg;
  wire signed [Z_W:0] z_plus = $signed({z_reg[Z_W-1], z_reg}) + $signed({{Z_W{1'b0}}, 1'b1});
  wire signed [Z_W:0] z_rounded = z_plus >>> 1;
  wire ncc_above = !z_rounded[Z_W] && (z_rounded[Z_W-1:NCC_W-1] != {(Z_W - NCC_W + 1) {1'b0}});
  wire ncc_below = z_rounded[Z_W] && (z_rounded[Z_W-1:NCC_W-1] != {(Z_W - NCC_W + 1) {1'b1}});

  always @(posedge clk) begin
    if (zero_reg[STAGES-2]) begin
      ncc_reg <= {NCC_W{1'b0}};
    end else if (ncc_above) begin
      ncc_reg <= {1'b0, {(NCC_W - 1) {1'b1}}};
    end else if (ncc_below) begin
      ncc_reg <= {1'b1, {(NCC_W - 1) {1'b0}}};
    end else begin
      ncc_reg <= z_rounded[NCC_W-1:0];
    end
  end

  assign m_valid = valid_reg[STAGES-1];
  assign m_ncc   = ncc_reg;
  assign m_tag   = tag_reg[STAGES-1];

endmodule
