// Exact score comparison

`include "ill_ste_defs.vh"

module ill_ste_peak_exact (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    output wire s_ready,
    input wire [`ILL_ACC_W-1:0] s_x_corr,
    input wire [`ILL_ACC_W-1:0] s_x_energy,
    input wire [`ILL_ACC_W-1:0] s_y_corr,
    input wire [`ILL_ACC_W-1:0] s_y_energy,
    output wire m_valid,
    output wire m_x_greater,
    output wire m_equal
);

  // Both sides of |Cx|^2 Ey - |Cy|^2 Ex are formed in 16-bit limbs, one
  // column of partial products per side and cycle, so that each column sum
  // fits a narrow accumulator.
  localparam ACC_W = `ILL_ACC_W;
  localparam LIMB_W = 16;
  localparam IN_LIMBS = ACC_W / LIMB_W;
  localparam SQUARE_LIMBS = 2 * IN_LIMBS;
  localparam SLOTS = IN_LIMBS;
  localparam INDEX_W = 3;
  localparam PRODUCT_W = 2 * LIMB_W;
  localparam COLUMN_W = PRODUCT_W + 2;
  localparam SUM_W = PRODUCT_W + 8;
  localparam SQUARE_COLUMNS = 2 * IN_LIMBS - 1;
  localparam CROSS_COLUMNS = SQUARE_LIMBS + IN_LIMBS - 1;
  localparam [INDEX_W-1:0] SQUARE_LAST_LIMB = IN_LIMBS[INDEX_W-1:0] - 1'b1;
  localparam [INDEX_W-1:0] CROSS_LAST_LIMB = SQUARE_LIMBS[INDEX_W-1:0] - 1'b1;
  localparam [INDEX_W-1:0] SQUARE_LAST_COLUMN = SQUARE_COLUMNS[INDEX_W-1:0] - 1'b1;
  localparam [INDEX_W-1:0] CROSS_LAST_COLUMN = CROSS_COLUMNS[INDEX_W-1:0] - 1'b1;

  // States
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_MAGNITUDE = 3'd1;
  localparam [STATE_W-1:0] ST_SQUARE = 3'd2;
  localparam [STATE_W-1:0] ST_CROSS = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd4;
  localparam [STATE_W-1:0] ST_DONE = 3'd5;

  reg [STATE_W-1:0] state_reg;
  reg [INDEX_W-1:0] column_reg;

  // Operands and square limbs
  reg [ACC_W-1:0] x_corr_reg;
  reg [ACC_W-1:0] y_corr_reg;
  reg [ACC_W-1:0] x_energy_reg;
  reg [ACC_W-1:0] y_energy_reg;
  reg [ACC_W-1:0] x_magnitude_reg;
  reg [ACC_W-1:0] y_magnitude_reg;
  reg [SQUARE_LIMBS*LIMB_W-1:0] x_square_reg;
  reg [SQUARE_LIMBS*LIMB_W-1:0] y_square_reg;

  // Operand stage
  reg operand_valid_reg;
  reg operand_cross_reg;
  reg operand_last_reg;
  reg [INDEX_W-1:0] operand_column_reg;
  reg [SLOTS*LIMB_W-1:0] operand_a_reg;
  reg [SLOTS*LIMB_W-1:0] operand_b_reg;
  reg [SLOTS*LIMB_W-1:0] operand_c_reg;
  reg [SLOTS*LIMB_W-1:0] operand_d_reg;

  // Product stage
  reg product_valid_reg;
  reg product_cross_reg;
  reg product_last_reg;
  reg [INDEX_W-1:0] product_column_reg;
  reg [SLOTS*PRODUCT_W-1:0] product_x_reg;
  reg [SLOTS*PRODUCT_W-1:0] product_y_reg;

  // Column stage
  reg column_valid_reg;
  reg column_cross_reg;
  reg column_last_reg;
  reg [INDEX_W-1:0] column_index_reg;
  reg [COLUMN_W-1:0] column_x_reg;
  reg [COLUMN_W-1:0] column_y_reg;

  // Accumulators
  reg [SUM_W-1:0] carry_x_reg;
  reg [SUM_W-1:0] carry_y_reg;
  reg [SUM_W-1:0] carry_cross_reg;
  reg nonzero_reg;

  wire accept = s_valid && (state_reg == ST_IDLE);
  wire issuing = (state_reg == ST_SQUARE) || (state_reg == ST_CROSS);
  wire cross_phase = (state_reg == ST_CROSS);
  wire column_last = cross_phase ? (column_reg == CROSS_LAST_COLUMN) : (column_reg == SQUARE_LAST_COLUMN);

  // Select the limb pairs of this column, slot j taking limb i = column - j
  reg [SLOTS*LIMB_W-1:0] operand_a;
  reg [SLOTS*LIMB_W-1:0] operand_b;
  reg [SLOTS*LIMB_W-1:0] operand_c;
  reg [SLOTS*LIMB_W-1:0] operand_d;
  reg [INDEX_W-1:0] limb_i;
  reg limb_used;
  integer slot;

  // Pad the limb arrays to every index value
  localparam INDEX_LIMBS = 1 << INDEX_W;
  wire [INDEX_LIMBS*LIMB_W-1:0] x_square_limbs = {
    {((INDEX_LIMBS - SQUARE_LIMBS) * LIMB_W) {1'b0}}, x_square_reg
  };
  wire [INDEX_LIMBS*LIMB_W-1:0] y_square_limbs = {
    {((INDEX_LIMBS - SQUARE_LIMBS) * LIMB_W) {1'b0}}, y_square_reg
  };
  wire [INDEX_LIMBS*LIMB_W-1:0] x_magnitude_limbs = {
    {((INDEX_LIMBS - IN_LIMBS) * LIMB_W) {1'b0}}, x_magnitude_reg
  };
  wire [INDEX_LIMBS*LIMB_W-1:0] y_magnitude_limbs = {
    {((INDEX_LIMBS - IN_LIMBS) * LIMB_W) {1'b0}}, y_magnitude_reg
  };

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      limb_i = column_reg - slot[INDEX_W-1:0];
      limb_used = (column_reg >= slot[INDEX_W-1:0]) && (limb_i <= (cross_phase ? CROSS_LAST_LIMB : SQUARE_LAST_LIMB));
      operand_a[slot*LIMB_W+:LIMB_W] = {LIMB_W{1'b0}};
      operand_b[slot*LIMB_W+:LIMB_W] = {LIMB_W{1'b0}};
      operand_c[slot*LIMB_W+:LIMB_W] = {LIMB_W{1'b0}};
      operand_d[slot*LIMB_W+:LIMB_W] = {LIMB_W{1'b0}};
      if (limb_used && cross_phase) begin
        operand_a[slot*LIMB_W+:LIMB_W] = x_square_limbs[limb_i*LIMB_W+:LIMB_W];
        operand_b[slot*LIMB_W+:LIMB_W] = y_energy_reg[slot*LIMB_W+:LIMB_W];
        operand_c[slot*LIMB_W+:LIMB_W] = y_square_limbs[limb_i*LIMB_W+:LIMB_W];
        operand_d[slot*LIMB_W+:LIMB_W] = x_energy_reg[slot*LIMB_W+:LIMB_W];
      end else if (limb_used) begin
        operand_a[slot*LIMB_W+:LIMB_W] = x_magnitude_limbs[limb_i*LIMB_W+:LIMB_W];
        operand_b[slot*LIMB_W+:LIMB_W] = x_magnitude_reg[slot*LIMB_W+:LIMB_W];
        operand_c[slot*LIMB_W+:LIMB_W] = y_magnitude_limbs[limb_i*LIMB_W+:LIMB_W];
        operand_d[slot*LIMB_W+:LIMB_W] = y_magnitude_reg[slot*LIMB_W+:LIMB_W];
      end
    end
  end

  // Sequence one comparison
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      state_reg  <= ST_IDLE;
      column_reg <= {INDEX_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            state_reg <= ST_MAGNITUDE;
          end
        end
        ST_MAGNITUDE: begin
          state_reg  <= ST_SQUARE;
          column_reg <= {INDEX_W{1'b0}};
        end
        ST_SQUARE, ST_CROSS: begin
          column_reg <= column_reg + 1'b1;
          if (column_last) begin
            column_reg <= {INDEX_W{1'b0}};
            state_reg  <= cross_phase ? ST_DRAIN : ST_CROSS;
          end
        end
        ST_DRAIN: begin
          if (!operand_valid_reg && !product_valid_reg && !column_valid_reg) begin
            state_reg <= ST_DONE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Capture the operands
  always @(posedge clk) begin
    if (accept) begin
      x_corr_reg   <= s_x_corr;
      y_corr_reg   <= s_y_corr;
      x_energy_reg <= s_x_energy;
      y_energy_reg <= s_y_energy;
    end
    if (state_reg == ST_MAGNITUDE) begin
      x_magnitude_reg <= x_corr_reg[ACC_W-1] ? (~x_corr_reg + 1'b1) : x_corr_reg;
      y_magnitude_reg <= y_corr_reg[ACC_W-1] ? (~y_corr_reg + 1'b1) : y_corr_reg;
    end
  end

  // Valid bits of the column pipeline
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      operand_valid_reg <= 1'b0;
      product_valid_reg <= 1'b0;
      column_valid_reg  <= 1'b0;
    end else begin
      operand_valid_reg <= issuing;
      product_valid_reg <= operand_valid_reg;
      column_valid_reg  <= product_valid_reg;
    end
  end

  // Register the selected limbs, so the multipliers start from flops
  always @(posedge clk) begin
    if (issuing) begin
      operand_cross_reg  <= cross_phase;
      operand_last_reg   <= column_last;
      operand_column_reg <= column_reg;
      operand_a_reg      <= operand_a;
      operand_b_reg      <= operand_b;
      operand_c_reg      <= operand_c;
      operand_d_reg      <= operand_d;
    end
  end

  // Multiply a column of limb pairs per side
  always @(posedge clk) begin
    if (operand_valid_reg) begin
      product_cross_reg  <= operand_cross_reg;
      product_last_reg   <= operand_last_reg;
      product_column_reg <= operand_column_reg;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        product_x_reg[slot*PRODUCT_W+:PRODUCT_W] <=
            operand_a_reg[slot*LIMB_W+:LIMB_W] * operand_b_reg[slot*LIMB_W+:LIMB_W];
        product_y_reg[slot*PRODUCT_W+:PRODUCT_W] <=
            operand_c_reg[slot*LIMB_W+:LIMB_W] * operand_d_reg[slot*LIMB_W+:LIMB_W];
      end
    end
  end

  // Sum each column
  always @(posedge clk) begin
    if (product_valid_reg) begin
      column_cross_reg <= product_cross_reg;
      column_last_reg <= product_last_reg;
      column_index_reg <= product_column_reg;
      column_x_reg <= {2'b00, product_x_reg[0+:PRODUCT_W]} + {2'b00, product_x_reg[PRODUCT_W+:PRODUCT_W]} +
          {2'b00, product_x_reg[2*PRODUCT_W+:PRODUCT_W]};
      column_y_reg <= {2'b00, product_y_reg[0+:PRODUCT_W]} + {2'b00, product_y_reg[PRODUCT_W+:PRODUCT_W]} +
          {2'b00, product_y_reg[2*PRODUCT_W+:PRODUCT_W]};
    end
  end

  wire [SUM_W-1:0] total_x = carry_x_reg + {{(SUM_W - COLUMN_W) {1'b0}}, column_x_reg};
  wire [SUM_W-1:0] total_y = carry_y_reg + {{(SUM_W - COLUMN_W) {1'b0}}, column_y_reg};
  wire [SUM_W-1:0] total_cross = carry_cross_reg + {{(SUM_W - COLUMN_W) {1'b0}}, column_x_reg} -
      {{(SUM_W - COLUMN_W) {1'b0}}, column_y_reg};
  wire [SUM_W-1:0] carry_cross = {{LIMB_W{total_cross[SUM_W-1]}}, total_cross[SUM_W-1:LIMB_W]};
  wire limb_nonzero = (total_cross[LIMB_W-1:0] != {LIMB_W{1'b0}});

  // Accumulate columns and emit limbs
  always @(posedge clk) begin
    if (state_reg == ST_MAGNITUDE) begin
      carry_x_reg <= {SUM_W{1'b0}};
      carry_y_reg <= {SUM_W{1'b0}};
      carry_cross_reg <= {SUM_W{1'b0}};
      nonzero_reg <= 1'b0;
    end else if (column_valid_reg && !column_cross_reg) begin
      carry_x_reg <= {{LIMB_W{1'b0}}, total_x[SUM_W-1:LIMB_W]};
      carry_y_reg <= {{LIMB_W{1'b0}}, total_y[SUM_W-1:LIMB_W]};
      x_square_reg[column_index_reg*LIMB_W+:LIMB_W] <= total_x[LIMB_W-1:0];
      y_square_reg[column_index_reg*LIMB_W+:LIMB_W] <= total_y[LIMB_W-1:0];
      if (column_last_reg) begin
        x_square_reg[(SQUARE_LIMBS-1)*LIMB_W+:LIMB_W] <= total_x[2*LIMB_W-1:LIMB_W];
        y_square_reg[(SQUARE_LIMBS-1)*LIMB_W+:LIMB_W] <= total_y[2*LIMB_W-1:LIMB_W];
      end
    end else if (column_valid_reg) begin
      carry_cross_reg <= carry_cross;
      nonzero_reg <= nonzero_reg || limb_nonzero;
    end
  end

  // Read the sign of what is left above the last column
  wire high_zero = (carry_cross_reg == {SUM_W{1'b0}});

  assign s_ready = (state_reg == ST_IDLE);
  assign m_valid = (state_reg == ST_DONE);
  assign m_x_greater = !carry_cross_reg[SUM_W-1] && (!high_zero || nonzero_reg);
  assign m_equal = high_zero && !nonzero_reg;

endmodule
