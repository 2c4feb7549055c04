// Behavioral model of the fakeregfile_64x64 register file macro

module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  localparam WORDS = 64;

  reg [63:0] mem_reg[0:WORDS-1];

`ifndef SYNTHESIS
  // Fill with random words at power-up, as silicon does, so unwritten words read as defined values
  integer word;
  initial begin
    for (word = 0; word < WORDS; word = word + 1) begin
      mem_reg[word] = {$urandom, $urandom};
    end
  end
`endif

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read into the held output
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_reg[raddr_in];
    end
  end

endmodule
