// Rounded integer square root

`include "ill_pwb_defs.vh"

module ill_pwb_isqrt #(
    parameter TAG_W = 8
) (
    input wire aclk,
    input wire aresetn,
    input wire s_valid,
    input wire [`ILL_PWB_RADICAND_W-1:0] s_radicand,
    input wire [TAG_W-1:0] s_tag,
    output wire m_valid,
    output wire [`ILL_PWB_RX_W-1:0] m_root,
    output wire signed [`ILL_PWB_RESIDUAL_W-1:0] m_residual,
    output wire [TAG_W-1:0] m_tag
);

  localparam RADICAND_W = `ILL_PWB_RADICAND_W;
  localparam ROOT_W = `ILL_PWB_RX_W;
  localparam RESIDUAL_W = `ILL_PWB_RESIDUAL_W;

  // Digit steps: two a stage, with the radicand padded to a whole number of stages
  localparam STEPS_PER_STAGE = 2;
  localparam DIGITS = (RADICAND_W + 1) / 2;
  localparam STAGES = (DIGITS + STEPS_PER_STAGE - 1) / STEPS_PER_STAGE;
  localparam PAD_DIGITS = STAGES * STEPS_PER_STAGE;
  localparam PAD_W = 2 * PAD_DIGITS;

  // Widest root and remainder, after the last digit
  localparam FLOOR_W = PAD_DIGITS;
  localparam REM_W = FLOOR_W + 1;

  // Stage widths
  function integer root_width;
    input integer stage;
    begin
      root_width = STEPS_PER_STAGE * (stage + 1);
    end
  endfunction

  function integer bits_width;
    input integer stage;
    begin
      bits_width = PAD_W - 2 * STEPS_PER_STAGE * (stage + 1);
    end
  endfunction

  // Chains between the stages, zero-extended to the widest value
  wire [STAGES:0] valid_chain;
  wire [TAG_W-1:0] tag_chain[0:STAGES];
  wire [FLOOR_W-1:0] root_chain[0:STAGES];
  wire [REM_W-1:0] remainder_chain[0:STAGES];
  wire [PAD_W-1:0] bits_chain[0:STAGES];

  assign valid_chain[0] = s_valid;
  assign tag_chain[0] = s_tag;
  assign root_chain[0] = {FLOOR_W{1'b0}};
  assign remainder_chain[0] = {REM_W{1'b0}};
  assign bits_chain[0] = {{(PAD_W - RADICAND_W) {1'b0}}, s_radicand};

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam STAGE_ROOT_W = root_width(stage);
      localparam STAGE_REM_W = STAGE_ROOT_W + 1;
      localparam STAGE_SHIFT_W = STAGE_REM_W + 1;
      localparam STAGE_BITS_W = bits_width(stage);

      reg valid_reg;
      reg [TAG_W-1:0] tag_reg;
      reg [STAGE_ROOT_W-1:0] root_reg;
      reg [STAGE_REM_W-1:0] remainder_reg;
      reg [STAGE_ROOT_W-1:0] root_step;
      reg [STAGE_REM_W-1:0] remainder_step;
      reg [PAD_W-1:0] bits_step;
      reg [STAGE_SHIFT_W-1:0] remainder_shifted;
      reg [STAGE_SHIFT_W-1:0] difference;
      reg [FLOOR_W-1:0] root_wide;
      reg [REM_W-1:0] remainder_wide;
      integer step;

      // Take two digits: subtract the trial root 4 f + 1 where it fits
      // A remainder that fits is below 2^STAGE_REM_W, so the top bit of the
      // difference is its sign.
      always @(*) begin
        root_step = root_chain[stage][STAGE_ROOT_W-1:0];
        remainder_step = remainder_chain[stage][STAGE_REM_W-1:0];
        bits_step = bits_chain[stage];
        for (step = 0; step < STEPS_PER_STAGE; step = step + 1) begin
          remainder_shifted = {remainder_step[STAGE_REM_W-2:0], bits_step[PAD_W-1-:2]};
          difference = remainder_shifted - {1'b0, root_step[STAGE_ROOT_W-2:0], 2'b01};
          if (difference[STAGE_SHIFT_W-1]) begin
            remainder_step = remainder_shifted[STAGE_REM_W-1:0];
            root_step = {root_step[STAGE_ROOT_W-2:0], 1'b0};
          end else begin
            remainder_step = difference[STAGE_REM_W-1:0];
            root_step = {root_step[STAGE_ROOT_W-2:0], 1'b1};
          end
          bits_step = {bits_step[PAD_W-3:0], 2'b00};
        end
      end

      // Clear the valid bit in reset
      always @(posedge aclk) begin
        if (!aresetn) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_chain[stage];
        end
      end

      // Register the partial root and remainder
      always @(posedge aclk) begin
        if (valid_chain[stage]) begin
          tag_reg <= tag_chain[stage];
          root_reg <= root_step;
          remainder_reg <= remainder_step;
        end
      end

      // Widen for the next stage
      always @(*) begin
        root_wide = {FLOOR_W{1'b0}};
        root_wide[STAGE_ROOT_W-1:0] = root_reg;
        remainder_wide = {REM_W{1'b0}};
        remainder_wide[STAGE_REM_W-1:0] = remainder_reg;
      end

      assign valid_chain[stage+1] = valid_reg;
      assign tag_chain[stage+1] = tag_reg;
      assign root_chain[stage+1] = root_wide;
      assign remainder_chain[stage+1] = remainder_wide;

      if (STAGE_BITS_W > 0) begin : g_bits
        reg [STAGE_BITS_W-1:0] bits_reg;

        // Carry the digits still to take
        always @(posedge aclk) begin
          if (valid_chain[stage]) begin
            bits_reg <= bits_step[PAD_W-1-:STAGE_BITS_W];
          end
        end

        assign bits_chain[stage+1] = {bits_reg, {(PAD_W - STAGE_BITS_W) {1'b0}}};
      end else begin : g_no_bits
        assign bits_chain[stage+1] = {PAD_W{1'b0}};
      end
    end
  endgenerate

  // Round half up
  // The floor root f leaves 0 <= rem <= 2 f, so the root rises when rem > f.
  wire [FLOOR_W-1:0] floor_root = root_chain[STAGES];
  wire [REM_W-1:0] floor_remainder = remainder_chain[STAGES];
  wire round_up = (floor_remainder > {1'b0, floor_root});
  wire [RESIDUAL_W-1:0] remainder_down =
      floor_remainder[RESIDUAL_W-1:0] - {1'b0, floor_root[ROOT_W-1:0], 1'b1};

  reg out_valid_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg [ROOT_W-1:0] out_root_reg;
  reg [RESIDUAL_W-1:0] out_residual_reg;

  // Clear the output valid in reset
  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_chain[STAGES];
    end
  end

  // Register the rounded root and its residual
  always @(posedge aclk) begin
    if (valid_chain[STAGES]) begin
      out_tag_reg <= tag_chain[STAGES];
      if (round_up) begin
        out_root_reg <= floor_root[ROOT_W-1:0] + {{(ROOT_W - 1) {1'b0}}, 1'b1};
        out_residual_reg <= remainder_down[RESIDUAL_W-1:0];
      end else begin
        out_root_reg <= floor_root[ROOT_W-1:0];
        out_residual_reg <= floor_remainder[RESIDUAL_W-1:0];
      end
    end
  end

  assign m_valid = out_valid_reg;
  assign m_root = out_root_reg;
  assign m_residual = out_residual_reg;
  assign m_tag = out_tag_reg;

endmodule
