// Planner receive term

`include "ill_pwb_defs.vh"

module ill_pwb_seq_receive (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire round_start,
    input wire round_end,

    // Candidate's last row and job
    input wire [`ILL_PWB_ROW_W-1:0] row1,
    input wire [`ILL_PWB_SLOPE_W-1:0] slope,
    input wire [`ILL_PWB_AMIN16_W-1:0] amin16,
    input wire [`ILL_PWB_XPOS_W-1:0] span16,

    // Rounded root of the round
    output wire ready,
    output wire [`ILL_PWB_RX64_W-1:0] rx64
);

  localparam ROW_W = `ILL_PWB_ROW_W;
  localparam BLOCK_SHIFT = 10;
  localparam SLOPE_PRODUCT_W = ROW_W + `ILL_PWB_SLOPE_W;
  localparam APERTURE_W = SLOPE_PRODUCT_W - BLOCK_SHIFT;
  localparam SPAN_W = `ILL_PWB_XPOS_W;
  localparam SQUARE_W = 2 * SPAN_W;
  localparam ROW_SQUARE_W = 2 * ROW_W;
  localparam RADICAND_W = `ILL_PWB_RADICAND_W;
  localparam RX_W = `ILL_PWB_RX_W;
  localparam RX64_W = `ILL_PWB_RX64_W;
  localparam RESIDUAL_W = `ILL_PWB_RESIDUAL_W;
  localparam ROUND_W = RX_W + 10;
  localparam TRIPLE_W = RX_W + 2;
  localparam QUARTERS = 4;

  // Quarter-step rounding of the root: 64 e against 16 r or 48 r plus 1 or 9
  localparam [ROUND_W-1:0] QUARTER_NEAR = 1;
  localparam [ROUND_W-1:0] QUARTER_FAR = 9;
  localparam [RX64_W-1:0] RX64_LOW = 2;

  reg round_tag_reg;
  reg root_go_reg;
  reg slope_valid_reg;
  reg [APERTURE_W-1:0] slope_aperture_reg;
  reg [ROW_SQUARE_W-1:0] row_square_reg;
  reg offset_valid_reg;
  reg [SPAN_W-1:0] offset_reg;
  reg [ROW_SQUARE_W-1:0] offset_row_square_reg;
  reg offset_square_valid_reg;
  reg [SQUARE_W-1:0] offset_square_reg;
  reg [ROW_SQUARE_W-1:0] radicand_row_square_reg;
  reg radicand_valid_reg;
  reg [RADICAND_W-1:0] radicand_reg;
  reg root_wait_reg;
  reg root_ready_reg;
  reg root_held_reg;
  reg [RX_W-1:0] root_reg;
  reg [RESIDUAL_W-1:0] residual_reg;
  reg [TRIPLE_W-1:0] root_triple_reg;
  reg quarter_valid_reg;
  reg [QUARTERS-1:0] quarter_reg;
  reg [RX64_W-1:0] rx64_reg;

  wire root_valid;
  wire [RX_W-1:0] root_value;
  wire root_tag;
  wire [RESIDUAL_W-1:0] root_residual;

  wire root_take = root_wait_reg && root_valid && (root_tag == round_tag_reg);

  // Square the candidate's last row and find its half-aperture. The floor of
  // n G / 1024 drops the low product bits.
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOPE_PRODUCT_W-1:0] slope_product = row1 * slope;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      root_go_reg <= 1'b0;
      slope_valid_reg <= 1'b0;
      offset_valid_reg <= 1'b0;
      offset_square_valid_reg <= 1'b0;
      radicand_valid_reg <= 1'b0;
    end else begin
      root_go_reg <= round_start;
      slope_valid_reg <= root_go_reg;
      offset_valid_reg <= slope_valid_reg;
      offset_square_valid_reg <= offset_valid_reg;
      radicand_valid_reg <= offset_square_valid_reg;
    end
  end

  always @(posedge aclk) begin
    if (root_go_reg) begin
      slope_aperture_reg <= slope_product[SLOPE_PRODUCT_W-1:BLOCK_SHIFT];
      row_square_reg <= row1 * row1;
    end
  end

  // Widest in-aperture offset: a16 - 1, but no more than the array's span
  wire [APERTURE_W-1:0] amin_wide = {{(APERTURE_W - `ILL_PWB_AMIN16_W) {1'b0}}, amin16};
  wire [APERTURE_W-1:0] aperture = (slope_aperture_reg > amin_wide) ? slope_aperture_reg : amin_wide;
  wire [SPAN_W-1:0] aperture_less = aperture[SPAN_W-1:0] - 1'b1;
  wire [APERTURE_W-1:0] span_wide = {{(APERTURE_W - SPAN_W) {1'b0}}, span16};

  always @(posedge aclk) begin
    if (slope_valid_reg) begin
      offset_reg <= (aperture > span_wide) ? span16 : aperture_less;
      offset_row_square_reg <= row_square_reg;
    end
  end

  always @(posedge aclk) begin
    if (offset_valid_reg) begin
      offset_square_reg <= offset_reg * offset_reg;
      radicand_row_square_reg <= offset_row_square_reg;
    end
  end

  // Add 64 n1^2 and the offset's square
  always @(posedge aclk) begin
    if (offset_square_valid_reg) begin
      radicand_reg <= {{(RADICAND_W - ROW_SQUARE_W - 6) {1'b0}}, radicand_row_square_reg, 6'd0} +
          {{(RADICAND_W - SQUARE_W) {1'b0}}, offset_square_reg};
    end
  end

  ill_pwb_isqrt #(
      .TAG_W(1)
  ) u_isqrt (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_valid(radicand_valid_reg),
      .s_radicand(radicand_reg),
      .s_tag(round_tag_reg),
      .m_valid(root_valid),
      .m_root(root_value),
      .m_residual(root_residual),
      .m_tag(root_tag)
  );

  // Take the root of this round only, then round it to T/64
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      round_tag_reg <= 1'b0;
      root_wait_reg <= 1'b0;
      root_held_reg <= 1'b0;
      quarter_valid_reg <= 1'b0;
      root_ready_reg <= 1'b0;
    end else begin
      root_held_reg <= root_take;
      quarter_valid_reg <= root_held_reg;
      if (round_end) begin
        round_tag_reg  <= !round_tag_reg;
        root_ready_reg <= 1'b0;
      end else if (quarter_valid_reg) begin
        root_ready_reg <= 1'b1;
      end
      if (root_go_reg) begin
        root_wait_reg <= 1'b1;
      end else if (root_take) begin
        root_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (root_take) begin
      root_reg <= root_value;
      residual_reg <= root_residual;
      root_triple_reg <= {2'b00, root_value} + {1'b0, root_value, 1'b0};
    end
  end

  // Count the quarter steps that (4 r + j + 1/2)^2 <= 16 N passes for j = -2
  // to 1. The radicand is at least 15^2 here, so r is never zero.
  wire [ROUND_W-1:0] residual_64 = {
    {(ROUND_W - RESIDUAL_W - 6) {residual_reg[RESIDUAL_W-1]}}, residual_reg, 6'd0
  };
  wire [ROUND_W-1:0] root_16 = {{(ROUND_W - RX_W - 4) {1'b0}}, root_reg, 4'd0};
  wire [ROUND_W-1:0] root_48 = {{(ROUND_W - TRIPLE_W - 4) {1'b0}}, root_triple_reg, 4'd0};
  wire [ROUND_W-1:0] above_far_low = residual_64 + root_48 - QUARTER_FAR;
  wire [ROUND_W-1:0] above_near_low = residual_64 + root_16 - QUARTER_NEAR;
  wire [ROUND_W-1:0] above_near_high = residual_64 - root_16 - QUARTER_NEAR;
  wire [ROUND_W-1:0] above_far_high = residual_64 - root_48 - QUARTER_FAR;

  always @(posedge aclk) begin
    if (root_held_reg) begin
      quarter_reg <= {
        !above_far_high[ROUND_W-1],
        !above_near_high[ROUND_W-1],
        !above_near_low[ROUND_W-1],
        !above_far_low[ROUND_W-1]
      };
    end
  end

  // Form rx64 = 4 r - 2 plus the quarter steps
  wire [2:0] quarter_count = {2'b00, quarter_reg[0]} + {2'b00, quarter_reg[1]} + {2'b00, quarter_reg[2]} +
      {2'b00, quarter_reg[3]};

  always @(posedge aclk) begin
    if (quarter_valid_reg) begin
      rx64_reg <= {root_reg, 2'b00} + {{(RX64_W - 3) {1'b0}}, quarter_count} - RX64_LOW;
    end
  end

  assign ready = root_ready_reg;
  assign rx64  = rx64_reg;

endmodule
