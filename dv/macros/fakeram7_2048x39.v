// Behavioral model of the fakeram7_2048x39 SRAM macro

module fakeram7_2048x39 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [10:0] addr_in,
    input wire [38:0] wd_in,
    output reg [38:0] rd_out
);

  localparam WORDS = 2048;

  reg [38:0] mem_reg[0:WORDS-1];

`ifndef SYNTHESIS
  // Fill with random words at power-up, as silicon does, so unwritten words read as defined values
  integer word;
  // Only the low 39 bits of each random fill are stored
  // verilator lint_off UNUSEDSIGNAL
  reg [63:0] fill;
  // verilator lint_on UNUSEDSIGNAL
  initial begin
    for (word = 0; word < WORDS; word = word + 1) begin
      fill = {$urandom, $urandom};
      mem_reg[word] = fill[38:0];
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
