// Carry-save row reduction

module ill_ste_csa_reduce #(
    parameter ROWS  = 3,
    parameter WIDTH = 8
) (
    input wire [ROWS*WIDTH-1:0] rows,
    output wire [2*WIDTH-1:0] reduced
);

  // Reduce the rows to a sum row (low half) and a carry row (high half).
  // Each step takes the three oldest rows and queues their sum and carry.
  function [2*WIDTH-1:0] reduce;
    input [ROWS*WIDTH-1:0] in_rows;
    reg [(3*ROWS-4)*WIDTH-1:0] queue;
    reg [WIDTH-1:0] a;
    reg [WIDTH-1:0] b;
    reg [WIDTH-1:0] c;
    integer step;
    begin
      queue[ROWS*WIDTH-1:0] = in_rows;
      for (step = 0; step < ROWS - 2; step = step + 1) begin
        a = queue[(3*step)*WIDTH+:WIDTH];
        b = queue[(3*step+1)*WIDTH+:WIDTH];
        c = queue[(3*step+2)*WIDTH+:WIDTH];
        queue[(ROWS+2*step)*WIDTH+:WIDTH] = a ^ b ^ c;
        queue[(ROWS+2*step+1)*WIDTH+:WIDTH] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      reduce = queue[(3*ROWS-6)*WIDTH+:2*WIDTH];
    end
  endfunction

  assign reduced = reduce(rows);

endmodule
