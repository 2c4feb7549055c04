// Peak lag normalization

`include "ill_ste_defs.vh"

module ill_ste_peak_prep #(
    parameter MANT_W  = 16,
    parameter EXP_Q_W = 7,
    parameter EXP_E_W = 6,
    parameter CLASS_W = 2
) (
    input wire clk,
    input wire enable,
    input wire in_legal,
    input wire [`ILL_ACC_W-1:0] in_corr,
    input wire [`ILL_ACC_W-1:0] in_energy,
    input wire [`ILL_LAG_A_W-1:0] in_lag_a,
    input wire [`ILL_LAG_L_W-1:0] in_lag_l,
    output wire out_legal,
    output wire [CLASS_W-1:0] out_class,
    output wire [`ILL_LAG_A_W-1:0] out_lag_a,
    output wire [`ILL_LAG_L_W-1:0] out_lag_l,
    output wire [MANT_W-1:0] out_mant_q,
    output wire [EXP_Q_W-1:0] out_exp_q,
    output wire [MANT_W-1:0] out_mant_e,
    output wire [EXP_E_W-1:0] out_exp_e,
    output wire out_inexact,
    output wire [`ILL_ACC_W-1:0] out_corr,
    output wire [`ILL_ACC_W-1:0] out_energy
);

  localparam ACC_W = `ILL_ACC_W;
  localparam SQUARE_W = 2 * MANT_W;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam DROP_W = ACC_W - MANT_W;
  localparam [EXP_E_W-1:0] TOP_BIT = ACC_W - 1;

  // Score classes
  localparam [CLASS_W-1:0] CLASS_ZERO = 2'd0;
  localparam [CLASS_W-1:0] CLASS_POSITIVE = 2'd1;
  localparam [CLASS_W-1:0] CLASS_NEGATIVE = 2'd2;

  // Count leading zeros
  function [EXP_E_W-1:0] leading_zeros;
    input [ACC_W-1:0] value;
    integer bit_index;
    begin
      leading_zeros = TOP_BIT;
      for (bit_index = 0; bit_index < ACC_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = TOP_BIT - bit_index[EXP_E_W-1:0];
        end
      end
    end
  endfunction

  // Magnitude stage
  reg one_legal_reg;
  reg [CLASS_W-1:0] one_class_reg;
  reg [`ILL_LAG_A_W-1:0] one_lag_a_reg;
  reg [`ILL_LAG_L_W-1:0] one_lag_l_reg;
  reg [ACC_W-1:0] one_magnitude_reg;
  reg [MANT_W-1:0] one_mant_e_reg;
  reg [EXP_E_W-1:0] one_exp_e_reg;
  reg one_inexact_e_reg;
  reg [ACC_W-1:0] one_corr_reg;
  reg [ACC_W-1:0] one_energy_reg;

  // Normalize stage
  reg two_legal_reg;
  reg [CLASS_W-1:0] two_class_reg;
  reg [`ILL_LAG_A_W-1:0] two_lag_a_reg;
  reg [`ILL_LAG_L_W-1:0] two_lag_l_reg;
  reg [MANT_W-1:0] two_mant_c_reg;
  reg [EXP_E_W-1:0] two_exp_c_reg;
  reg [MANT_W-1:0] two_mant_e_reg;
  reg [EXP_E_W-1:0] two_exp_e_reg;
  reg two_inexact_reg;
  reg [ACC_W-1:0] two_corr_reg;
  reg [ACC_W-1:0] two_energy_reg;

  // Partial square stage
  reg part_legal_reg;
  reg [CLASS_W-1:0] part_class_reg;
  reg [`ILL_LAG_A_W-1:0] part_lag_a_reg;
  reg [`ILL_LAG_L_W-1:0] part_lag_l_reg;
  reg [PART_W-1:0] part_high_reg;
  reg [PART_W-1:0] part_cross_reg;
  reg [PART_W-1:0] part_low_reg;
  reg [EXP_E_W-1:0] part_exp_c_reg;
  reg [MANT_W-1:0] part_mant_e_reg;
  reg [EXP_E_W-1:0] part_exp_e_reg;
  reg part_inexact_reg;
  reg [ACC_W-1:0] part_corr_reg;
  reg [ACC_W-1:0] part_energy_reg;

  // Square stage
  reg three_legal_reg;
  reg [CLASS_W-1:0] three_class_reg;
  reg [`ILL_LAG_A_W-1:0] three_lag_a_reg;
  reg [`ILL_LAG_L_W-1:0] three_lag_l_reg;
  reg [MANT_W-1:0] three_mant_q_reg;
  reg [EXP_Q_W-1:0] three_exp_q_reg;
  reg [MANT_W-1:0] three_mant_e_reg;
  reg [EXP_E_W-1:0] three_exp_e_reg;
  reg three_inexact_reg;
  reg [ACC_W-1:0] three_corr_reg;
  reg [ACC_W-1:0] three_energy_reg;

  reg [CLASS_W-1:0] in_class;
  wire [EXP_E_W-1:0] energy_zeros = leading_zeros(in_energy);
  wire [EXP_E_W-1:0] magnitude_zeros = leading_zeros(one_magnitude_reg);

  // Keep the top bits of each normalized value and note any bit dropped
  wire [ACC_W-1:0] energy_shifted = in_energy << energy_zeros;
  wire [ACC_W-1:0] magnitude_shifted = one_magnitude_reg << magnitude_zeros;
  wire energy_dropped = |energy_shifted[DROP_W-1:0];
  wire magnitude_dropped = |magnitude_shifted[DROP_W-1:0];

  // Square the mantissa in halves, summed a stage later
  wire [HALF_W-1:0] mant_c_high = two_mant_c_reg[MANT_W-1:HALF_W];
  wire [HALF_W-1:0] mant_c_low = two_mant_c_reg[HALF_W-1:0];
  wire [SQUARE_W-1:0] square = {part_high_reg, part_low_reg} + {{(HALF_W - 1) {1'b0}}, part_cross_reg, {(HALF_W + 1) {1'b0}}};
  wire square_top = square[SQUARE_W-1];
  wire square_dropped = square_top ? (|square[SQUARE_W-MANT_W-1:0]) : (|square[SQUARE_W-MANT_W-2:0]);

  // Classify the score sign
  always @(*) begin
    if ((in_energy == {ACC_W{1'b0}}) || (in_corr == {ACC_W{1'b0}})) begin
      in_class = CLASS_ZERO;
    end else if (in_corr[ACC_W-1]) begin
      in_class = CLASS_NEGATIVE;
    end else begin
      in_class = CLASS_POSITIVE;
    end
  end

  // Take the magnitude and normalize the energy
  always @(posedge clk) begin
    if (enable) begin
      one_legal_reg <= in_legal;
      one_class_reg <= in_class;
      one_lag_a_reg <= in_lag_a;
      one_lag_l_reg <= in_lag_l;
      one_magnitude_reg <= in_corr[ACC_W-1] ? (~in_corr + 1'b1) : in_corr;
      one_mant_e_reg <= energy_shifted[ACC_W-1-:MANT_W];
      one_exp_e_reg <= TOP_BIT - energy_zeros;
      one_inexact_e_reg <= energy_dropped;
      one_corr_reg <= in_corr;
      one_energy_reg <= in_energy;
    end
  end

  // Normalize the magnitude
  always @(posedge clk) begin
    if (enable) begin
      two_legal_reg  <= one_legal_reg;
      two_class_reg  <= one_class_reg;
      two_lag_a_reg  <= one_lag_a_reg;
      two_lag_l_reg  <= one_lag_l_reg;
      two_mant_c_reg <= magnitude_shifted[ACC_W-1-:MANT_W];
      two_exp_c_reg  <= TOP_BIT - magnitude_zeros;
      two_mant_e_reg <= one_mant_e_reg;
      two_exp_e_reg  <= one_exp_e_reg;
      two_inexact_reg <= one_inexact_e_reg || magnitude_dropped;
      two_corr_reg   <= one_corr_reg;
      two_energy_reg <= one_energy_reg;
    end
  end

  // Form the partial squares
  always @(posedge clk) begin
    if (enable) begin
      part_legal_reg <= two_legal_reg;
      part_class_reg <= two_class_reg;
      part_lag_a_reg <= two_lag_a_reg;
      part_lag_l_reg <= two_lag_l_reg;
      part_high_reg <= mant_c_high * mant_c_high;
      part_cross_reg <= mant_c_high * mant_c_low;
      part_low_reg <= mant_c_low * mant_c_low;
      part_exp_c_reg <= two_exp_c_reg;
      part_mant_e_reg <= two_mant_e_reg;
      part_exp_e_reg <= two_exp_e_reg;
      part_inexact_reg <= two_inexact_reg;
      part_corr_reg <= two_corr_reg;
      part_energy_reg <= two_energy_reg;
    end
  end

  // Sum the square and keep its top bits
  always @(posedge clk) begin
    if (enable) begin
      three_legal_reg <= part_legal_reg;
      three_class_reg <= part_class_reg;
      three_lag_a_reg <= part_lag_a_reg;
      three_lag_l_reg <= part_lag_l_reg;
      three_mant_q_reg <= square_top ? square[SQUARE_W-1-:MANT_W] : square[SQUARE_W-2-:MANT_W];
      three_exp_q_reg <= {part_exp_c_reg, 1'b0} + {{(EXP_Q_W - 1) {1'b0}}, square_top};
      three_mant_e_reg <= part_mant_e_reg;
      three_exp_e_reg <= part_exp_e_reg;
      three_inexact_reg <= part_inexact_reg || square_dropped;
      three_corr_reg <= part_corr_reg;
      three_energy_reg <= part_energy_reg;
    end
  end

  assign out_legal  = three_legal_reg;
  assign out_class  = three_class_reg;
  assign out_lag_a  = three_lag_a_reg;
  assign out_lag_l  = three_lag_l_reg;
  assign out_mant_q = three_mant_q_reg;
  assign out_exp_q  = three_exp_q_reg;
  assign out_mant_e = three_mant_e_reg;
  assign out_exp_e  = three_exp_e_reg;
  assign out_inexact = three_inexact_reg;
  assign out_corr   = three_corr_reg;
  assign out_energy = three_energy_reg;

endmodule
