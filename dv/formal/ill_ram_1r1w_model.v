// One-read one-write RAM model for small proofs

module ill_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 128
) (
    input wire clk,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] waddr,
    input wire [WIDTH-1:0] wdata,
    input wire re,
    input wire [$clog2(DEPTH)-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  // Keep the wrapper's contract at any size: a one-cycle read into a held output, and the old
  // word for a read of the address written in the same cycle
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (we) begin
      mem_reg[waddr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (re) begin
      rdata_reg <= mem_reg[raddr];
    end
  end

  assign rdata = rdata_reg;

endmodule
