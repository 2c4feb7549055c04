// Median of nine, pipelined

module ill_ste_seq_median #(
    parameter WIDTH = 20,
    parameter TAG_W = 1
) (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [9*WIDTH-1:0] in_values,
    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [WIDTH-1:0] out_median
);

  // One compare-exchange layer per stage, nine layers
  localparam LATENCY = 9;

  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];

  reg [WIDTH-1:0] a_reg[0:8];
  reg [WIDTH-1:0] b_reg[0:8];
  reg [WIDTH-1:0] c_reg[0:8];
  reg [WIDTH-1:0] d_reg[1:7];
  reg [WIDTH-1:0] e2_reg;
  reg [WIDTH-1:0] e4_reg;
  reg [WIDTH-1:0] e6_reg;
  reg [WIDTH-1:0] e7_reg;
  reg [WIDTH-1:0] f2_reg;
  reg [WIDTH-1:0] f4_reg;
  reg [WIDTH-1:0] f6_reg;
  reg [WIDTH-1:0] g2_reg;
  reg [WIDTH-1:0] g4_reg;
  reg [WIDTH-1:0] g6_reg;
  reg [WIDTH-1:0] h2_reg;
  reg [WIDTH-1:0] h4_reg;
  reg [WIDTH-1:0] median_reg;

  function [WIDTH-1:0] lower;
    input [WIDTH-1:0] first;
    input [WIDTH-1:0] second;
    begin
      lower = ($signed(first) < $signed(second)) ? first : second;
    end
  endfunction

  function [WIDTH-1:0] upper;
    input [WIDTH-1:0] first;
    input [WIDTH-1:0] second;
    begin
      upper = ($signed(first) < $signed(second)) ? second : first;
    end
  endfunction

  wire [WIDTH-1:0] p0 = in_values[0*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p1 = in_values[1*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p2 = in_values[2*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p3 = in_values[3*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p4 = in_values[4*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p5 = in_values[5*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p6 = in_values[6*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p7 = in_values[7*WIDTH+:WIDTH];
  wire [WIDTH-1:0] p8 = in_values[8*WIDTH+:WIDTH];

  // Sort pairs (1,2) (4,5) (7,8)
  always @(posedge aclk) begin
    a_reg[0] <= p0;
    a_reg[1] <= lower(p1, p2);
    a_reg[2] <= upper(p1, p2);
    a_reg[3] <= p3;
    a_reg[4] <= lower(p4, p5);
    a_reg[5] <= upper(p4, p5);
    a_reg[6] <= p6;
    a_reg[7] <= lower(p7, p8);
    a_reg[8] <= upper(p7, p8);
  end

  // Sort pairs (0,1) (3,4) (6,7)
  always @(posedge aclk) begin
    b_reg[0] <= lower(a_reg[0], a_reg[1]);
    b_reg[1] <= upper(a_reg[0], a_reg[1]);
    b_reg[2] <= a_reg[2];
    b_reg[3] <= lower(a_reg[3], a_reg[4]);
    b_reg[4] <= upper(a_reg[3], a_reg[4]);
    b_reg[5] <= a_reg[5];
    b_reg[6] <= lower(a_reg[6], a_reg[7]);
    b_reg[7] <= upper(a_reg[6], a_reg[7]);
    b_reg[8] <= a_reg[8];
  end

  // Sort pairs (1,2) (4,5) (7,8) again
  always @(posedge aclk) begin
    c_reg[0] <= b_reg[0];
    c_reg[1] <= lower(b_reg[1], b_reg[2]);
    c_reg[2] <= upper(b_reg[1], b_reg[2]);
    c_reg[3] <= b_reg[3];
    c_reg[4] <= lower(b_reg[4], b_reg[5]);
    c_reg[5] <= upper(b_reg[4], b_reg[5]);
    c_reg[6] <= b_reg[6];
    c_reg[7] <= lower(b_reg[7], b_reg[8]);
    c_reg[8] <= upper(b_reg[7], b_reg[8]);
  end

  // Sort pairs (0,3) (5,8) (4,7), keeping the values still needed
  always @(posedge aclk) begin
    d_reg[1] <= c_reg[1];
    d_reg[2] <= c_reg[2];
    d_reg[3] <= upper(c_reg[0], c_reg[3]);
    d_reg[4] <= lower(c_reg[4], c_reg[7]);
    d_reg[5] <= lower(c_reg[5], c_reg[8]);
    d_reg[6] <= c_reg[6];
    d_reg[7] <= upper(c_reg[4], c_reg[7]);
  end

  // Sort pairs (3,6) (1,4) (2,5)
  always @(posedge aclk) begin
    e2_reg <= lower(d_reg[2], d_reg[5]);
    e4_reg <= upper(d_reg[1], d_reg[4]);
    e6_reg <= upper(d_reg[3], d_reg[6]);
    e7_reg <= d_reg[7];
  end

  // Finish with (4,7) (4,2) (6,4) (4,2)
  always @(posedge aclk) begin
    f2_reg <= e2_reg;
    f4_reg <= lower(e4_reg, e7_reg);
    f6_reg <= e6_reg;
    g2_reg <= upper(f4_reg, f2_reg);
    g4_reg <= lower(f4_reg, f2_reg);
    g6_reg <= f6_reg;
    h2_reg <= g2_reg;
    h4_reg <= upper(g6_reg, g4_reg);
    median_reg <= lower(h4_reg, h2_reg);
  end

  // Carry the valid and tag alongside
  integer stage;
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge aclk) begin
    tag_reg[0] <= in_tag;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_tag = tag_reg[LATENCY-1];
  assign out_median = median_reg;

endmodule
