// Beamformer pipelined lane adder tree

module ill_pwb_taps_tree #(
    parameter INPUTS = 128,
    parameter INPUT_W = 24,
    parameter LEVELS_PER_STAGE = 2
) (
    input wire aclk,
    input wire [INPUTS*INPUT_W-1:0] values,
    output wire [INPUT_W+$clog2(INPUTS)-1:0] sum
);

  localparam LEVELS = $clog2(INPUTS);

  // Find where each level's sums start in the flat vector
  function integer level_offset;
    input integer level;
    integer below;
    begin
      level_offset = 0;
      for (below = 0; below < level; below = below + 1) begin
        level_offset = level_offset + (INPUTS >> below) * (INPUT_W + below);
      end
    end
  endfunction

  localparam TOTAL_W = level_offset(LEVELS + 1);

  wire [TOTAL_W-1:0] levels;

  assign levels[INPUTS*INPUT_W-1:0] = values;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = INPUTS >> level;
      localparam SUM_W = INPUT_W + level;
      localparam IN_OFFSET = level_offset(level - 1);
      localparam OUT_OFFSET = level_offset(level);
      localparam STAGED = (level % LEVELS_PER_STAGE == 0) || (level == LEVELS);

      for (node = 0; node < COUNT; node = node + 1) begin : g_node
        wire signed [SUM_W-2:0] left = levels[IN_OFFSET+2*node*(SUM_W-1)+:SUM_W-1];
        wire signed [SUM_W-2:0] right = levels[IN_OFFSET+(2*node+1)*(SUM_W-1)+:SUM_W-1];
        wire signed [SUM_W-1:0] total = left + right;

        if (STAGED) begin : g_staged
          reg [SUM_W-1:0] total_reg;

          always @(posedge aclk) begin
            total_reg <= total;
          end

          assign levels[OUT_OFFSET+node*SUM_W+:SUM_W] = total_reg;
        end else begin : g_direct
          assign levels[OUT_OFFSET+node*SUM_W+:SUM_W] = total;
        end
      end
    end
  endgenerate

  assign sum = levels[TOTAL_W-1-:INPUT_W+LEVELS];

endmodule
