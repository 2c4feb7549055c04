// Behavioral model of the fakeram7_64x256 SRAM macro

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output reg [255:0] rd_out
);

  localparam WORDS = 64;

  reg [255:0] mem_reg[0:WORDS-1];

`ifndef SYNTHESIS
  // Fill with random words at power-up, as silicon does, so unwritten words read as defined values
  integer word;
  initial begin
    for (word = 0; word < WORDS; word = word + 1) begin
      mem_reg[word] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
  end
`endif

  // Write, or read into the held output
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_reg[addr_in];
      end
    end
  end

endmodule
