// Restoring divider

module ill_pwb_seq_divide #(
    parameter NUM_W = 17,
    parameter DEN_W = 7
) (
    input wire aclk,
    input wire aresetn,
    input wire start,
    input wire [NUM_W-1:0] numerator,
    input wire [DEN_W-1:0] denominator,
    output wire done,
    output wire [NUM_W-1:0] quotient
);

  localparam STEP_W = $clog2(NUM_W + 1);
  localparam [STEP_W-1:0] STEPS = NUM_W;
  localparam [STEP_W-1:0] STEP_NONE = 0;

  reg [STEP_W-1:0] step_reg;
  reg done_reg;
  reg [DEN_W-1:0] divisor_reg;
  reg [DEN_W-1:0] remainder_reg;
  reg [NUM_W-1:0] shift_reg;

  // Trial subtraction of one quotient bit
  wire [DEN_W:0] partial = {remainder_reg, shift_reg[NUM_W-1]};
  wire [DEN_W+1:0] difference = {1'b0, partial} - {2'b00, divisor_reg};
  wire fits = !difference[DEN_W+1];

  // Count the steps
  always @(posedge aclk) begin
    if (!aresetn) begin
      step_reg <= STEP_NONE;
      done_reg <= 1'b0;
    end else if (start) begin
      step_reg <= STEPS;
      done_reg <= 1'b0;
    end else if (step_reg != STEP_NONE) begin
      step_reg <= step_reg - 1'b1;
      done_reg <= (step_reg == 1);
    end
  end

  // Shift the numerator through the remainder. A zero divisor gives all
  // ones and is never used, because the entry rules reject it first.
  always @(posedge aclk) begin
    if (start) begin
      divisor_reg <= denominator;
      remainder_reg <= {DEN_W{1'b0}};
      shift_reg <= numerator;
    end else if (step_reg != STEP_NONE) begin
      remainder_reg <= fits ? difference[DEN_W-1:0] : partial[DEN_W-1:0];
      shift_reg <= {shift_reg[NUM_W-2:0], fits};
    end
  end

  assign done = done_reg;
  assign quotient = shift_reg;

endmodule
