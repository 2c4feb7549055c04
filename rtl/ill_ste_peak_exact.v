// Exact score comparison

`include "ill_ste_defs.vh"

module ill_ste_peak_exact #(
    parameter NODES = 6,
    parameter NODE_W = 3
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire [NODES-1:0] node_near,
    input wire [NODES*2*`ILL_ACC_W-1:0] node_x_payload,
    input wire [NODES*2*`ILL_ACC_W-1:0] node_y_payload,
    output wire [NODES-1:0] node_resolve,
    output wire resolve_x_greater,
    output wire resolve_equal,
    output wire accept
);

  // Both sides of |Cx|^2 Ey - |Cy|^2 Ex are formed from 16 by 8-bit partial
  // products, all of a pair at once, so a new pair can enter every cycle.
  // Wide sums are reduced to two rows in one stage and added in the next,
  // because synthesis builds the rows and the final carry network apart and
  // both together miss the clock.
  localparam ACC_W = `ILL_ACC_W;
  localparam PAYLOAD_W = 2 * ACC_W;
  localparam LIMB_W = 16;
  localparam BYTE_W = 8;
  localparam PART_W = LIMB_W + BYTE_W;
  localparam IN_LIMBS = ACC_W / LIMB_W;
  localparam IN_BYTES = ACC_W / BYTE_W;
  localparam SQUARE_W = 2 * ACC_W;
  localparam SQUARE_LIMBS = SQUARE_W / LIMB_W;
  localparam SQUARE_PARTS = IN_LIMBS * IN_BYTES;
  localparam CROSS_PARTS = SQUARE_LIMBS * IN_BYTES;
  localparam DIFF_W = 150;
  localparam NODE_SLOTS = 1 << NODE_W;

  // Issue stage
  reg [NODES-1:0] issued_reg;
  reg in_valid_reg;
  reg [NODE_W-1:0] in_node_reg;
  reg [ACC_W-1:0] in_x_magnitude_reg;
  reg [ACC_W-1:0] in_y_magnitude_reg;
  reg [ACC_W-1:0] in_x_energy_reg;
  reg [ACC_W-1:0] in_y_energy_reg;

  // Square stages
  reg sp_valid_reg;
  reg [NODE_W-1:0] sp_node_reg;
  reg [SQUARE_PARTS*PART_W-1:0] sp_x_parts_reg;
  reg [SQUARE_PARTS*PART_W-1:0] sp_y_parts_reg;
  reg [ACC_W-1:0] sp_x_energy_reg;
  reg [ACC_W-1:0] sp_y_energy_reg;
  reg sr_valid_reg;
  reg [NODE_W-1:0] sr_node_reg;
  reg [SQUARE_W-1:0] sr_x_sum_reg;
  reg [SQUARE_W-1:0] sr_x_carry_reg;
  reg [SQUARE_W-1:0] sr_y_sum_reg;
  reg [SQUARE_W-1:0] sr_y_carry_reg;
  reg [ACC_W-1:0] sr_x_energy_reg;
  reg [ACC_W-1:0] sr_y_energy_reg;
  reg sq_valid_reg;
  reg [NODE_W-1:0] sq_node_reg;
  reg [SQUARE_W-1:0] sq_x_reg;
  reg [SQUARE_W-1:0] sq_y_reg;
  reg [ACC_W-1:0] sq_x_energy_reg;
  reg [ACC_W-1:0] sq_y_energy_reg;

  // Cross product stages
  reg cp_valid_reg;
  reg [NODE_W-1:0] cp_node_reg;
  reg [CROSS_PARTS*PART_W-1:0] cp_x_parts_reg;
  reg [CROSS_PARTS*PART_W-1:0] cp_y_parts_reg;
  reg cs_valid_reg;
  reg [NODE_W-1:0] cs_node_reg;
  reg [DIFF_W-1:0] cs_sum_reg;
  reg [DIFF_W-1:0] cs_carry_reg;

  // Result stage
  reg out_valid_reg;
  reg [NODE_W-1:0] out_node_reg;
  reg out_x_greater_reg;
  reg out_equal_reg;

  // Pick the lowest near node not yet issued
  wire [NODES-1:0] waiting = node_near & ~issued_reg;
  reg [NODE_W-1:0] pick;
  integer node;

  always @(*) begin
    pick = {NODE_W{1'b0}};
    for (node = NODES - 1; node >= 0; node = node - 1) begin
      if (waiting[node]) begin
        pick = node[NODE_W-1:0];
      end
    end
  end

  wire issue = |waiting;
  wire [NODE_SLOTS*PAYLOAD_W-1:0] x_slots = {{((NODE_SLOTS - NODES) * PAYLOAD_W) {1'b0}}, node_x_payload};
  wire [NODE_SLOTS*PAYLOAD_W-1:0] y_slots = {{((NODE_SLOTS - NODES) * PAYLOAD_W) {1'b0}}, node_y_payload};
  wire [PAYLOAD_W-1:0] x_pick = x_slots[pick*PAYLOAD_W+:PAYLOAD_W];
  wire [PAYLOAD_W-1:0] y_pick = y_slots[pick*PAYLOAD_W+:PAYLOAD_W];
  wire [ACC_W-1:0] x_corr = x_pick[PAYLOAD_W-1:ACC_W];
  wire [ACC_W-1:0] y_corr = y_pick[PAYLOAD_W-1:ACC_W];

  // Form the partial products of a value times its own bytes
  function [SQUARE_PARTS*PART_W-1:0] square_parts;
    input [ACC_W-1:0] value;
    integer i;
    integer j;
    begin
      for (i = 0; i < IN_LIMBS; i = i + 1) begin
        for (j = 0; j < IN_BYTES; j = j + 1) begin
          square_parts[(i*IN_BYTES+j)*PART_W+:PART_W] = value[i*LIMB_W+:LIMB_W] * value[j*BYTE_W+:BYTE_W];
        end
      end
    end
  endfunction

  // Form the partial products of a square times the bytes of an energy
  function [CROSS_PARTS*PART_W-1:0] cross_parts;
    input [SQUARE_W-1:0] square;
    input [ACC_W-1:0] energy;
    integer i;
    integer j;
    begin
      for (i = 0; i < SQUARE_LIMBS; i = i + 1) begin
        for (j = 0; j < IN_BYTES; j = j + 1) begin
          cross_parts[(i*IN_BYTES+j)*PART_W+:PART_W] = square[i*LIMB_W+:LIMB_W] * energy[j*BYTE_W+:BYTE_W];
        end
      end
    end
  endfunction

  // Place the partial products of a square in rows at their weights
  function [SQUARE_PARTS*SQUARE_W-1:0] square_rows;
    input [SQUARE_PARTS*PART_W-1:0] parts;
    integer i;
    integer j;
    begin
      for (i = 0; i < IN_LIMBS; i = i + 1) begin
        for (j = 0; j < IN_BYTES; j = j + 1) begin
          square_rows[(i*IN_BYTES+j)*SQUARE_W+:SQUARE_W] =
              {{(SQUARE_W - PART_W) {1'b0}}, parts[(i*IN_BYTES+j)*PART_W+:PART_W]} << (i * LIMB_W + j * BYTE_W);
        end
      end
    end
  endfunction

  localparam CROSS_ROWS = 2 * CROSS_PARTS + 1;

  // Place both cross products in rows, the second one negated. Its
  // inverted rows need one added per row, which the last row carries.
  function [CROSS_ROWS*DIFF_W-1:0] cross_rows;
    input [CROSS_PARTS*PART_W-1:0] x_parts;
    input [CROSS_PARTS*PART_W-1:0] y_parts;
    integer i;
    integer j;
    integer k;
    begin
      for (i = 0; i < SQUARE_LIMBS; i = i + 1) begin
        for (j = 0; j < IN_BYTES; j = j + 1) begin
          k = i * IN_BYTES + j;
          cross_rows[k*DIFF_W+:DIFF_W] =
              {{(DIFF_W - PART_W) {1'b0}}, x_parts[k*PART_W+:PART_W]} << (i * LIMB_W + j * BYTE_W);
          cross_rows[(CROSS_PARTS+k)*DIFF_W+:DIFF_W] =
              ~({{(DIFF_W - PART_W) {1'b0}}, y_parts[k*PART_W+:PART_W]} << (i * LIMB_W + j * BYTE_W));
        end
      end
      cross_rows[2*CROSS_PARTS*DIFF_W+:DIFF_W] = CROSS_PARTS;
    end
  endfunction


  // Track the nodes in flight
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      issued_reg <= {NODES{1'b0}};
    end else begin
      issued_reg <= (issued_reg | (issue ? ({{(NODES - 1) {1'b0}}, 1'b1} << pick) : {NODES{1'b0}})) & ~node_resolve;
    end
  end

  // Valid bits
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      in_valid_reg  <= 1'b0;
      sp_valid_reg  <= 1'b0;
      sr_valid_reg  <= 1'b0;
      sq_valid_reg  <= 1'b0;
      cp_valid_reg  <= 1'b0;
      cs_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      in_valid_reg  <= issue;
      sp_valid_reg  <= in_valid_reg;
      sr_valid_reg  <= sp_valid_reg;
      sq_valid_reg  <= sr_valid_reg;
      cp_valid_reg  <= sq_valid_reg;
      cs_valid_reg  <= cp_valid_reg;
      out_valid_reg <= cs_valid_reg;
    end
  end

  // Take the magnitudes
  always @(posedge clk) begin
    if (issue) begin
      in_node_reg <= pick;
      in_x_magnitude_reg <= x_corr[ACC_W-1] ? (~x_corr + 1'b1) : x_corr;
      in_y_magnitude_reg <= y_corr[ACC_W-1] ? (~y_corr + 1'b1) : y_corr;
      in_x_energy_reg <= x_pick[ACC_W-1:0];
      in_y_energy_reg <= y_pick[ACC_W-1:0];
    end
  end

  // Square the magnitudes
  always @(posedge clk) begin
    if (in_valid_reg) begin
      sp_node_reg <= in_node_reg;
      sp_x_parts_reg <= square_parts(in_x_magnitude_reg);
      sp_y_parts_reg <= square_parts(in_y_magnitude_reg);
      sp_x_energy_reg <= in_x_energy_reg;
      sp_y_energy_reg <= in_y_energy_reg;
    end
  end

  // Reduce each square to two rows
  wire [2*SQUARE_W-1:0] x_square_rows;
  wire [2*SQUARE_W-1:0] y_square_rows;

  ill_ste_csa_reduce #(
      .ROWS (SQUARE_PARTS),
      .WIDTH(SQUARE_W)
  ) u_x_square_reduce (
      .rows(square_rows(sp_x_parts_reg)),
      .reduced(x_square_rows)
  );

  ill_ste_csa_reduce #(
      .ROWS (SQUARE_PARTS),
      .WIDTH(SQUARE_W)
  ) u_y_square_reduce (
      .rows(square_rows(sp_y_parts_reg)),
      .reduced(y_square_rows)
  );

  always @(posedge clk) begin
    if (sp_valid_reg) begin
      sr_node_reg <= sp_node_reg;
      sr_x_sum_reg <= x_square_rows[0+:SQUARE_W];
      sr_x_carry_reg <= x_square_rows[SQUARE_W+:SQUARE_W];
      sr_y_sum_reg <= y_square_rows[0+:SQUARE_W];
      sr_y_carry_reg <= y_square_rows[SQUARE_W+:SQUARE_W];
      sr_x_energy_reg <= sp_x_energy_reg;
      sr_y_energy_reg <= sp_y_energy_reg;
    end
  end

  // Add the rows of each square
  always @(posedge clk) begin
    if (sr_valid_reg) begin
      sq_node_reg <= sr_node_reg;
      sq_x_reg <= sr_x_sum_reg + sr_x_carry_reg;
      sq_y_reg <= sr_y_sum_reg + sr_y_carry_reg;
      sq_x_energy_reg <= sr_x_energy_reg;
      sq_y_energy_reg <= sr_y_energy_reg;
    end
  end

  // Multiply each square by the other side's energy
  always @(posedge clk) begin
    if (sq_valid_reg) begin
      cp_node_reg <= sq_node_reg;
      cp_x_parts_reg <= cross_parts(sq_x_reg, sq_y_energy_reg);
      cp_y_parts_reg <= cross_parts(sq_y_reg, sq_x_energy_reg);
    end
  end

  // Reduce the difference of the cross products to two rows
  wire [2*DIFF_W-1:0] diff_rows;

  ill_ste_csa_reduce #(
      .ROWS (CROSS_ROWS),
      .WIDTH(DIFF_W)
  ) u_difference_reduce (
      .rows(cross_rows(cp_x_parts_reg, cp_y_parts_reg)),
      .reduced(diff_rows)
  );

  always @(posedge clk) begin
    if (cp_valid_reg) begin
      cs_node_reg <= cp_node_reg;
      cs_sum_reg <= diff_rows[0+:DIFF_W];
      cs_carry_reg <= diff_rows[DIFF_W+:DIFF_W];
    end
  end

  // Read the sign of the difference
  wire [DIFF_W-1:0] difference = cs_sum_reg + cs_carry_reg;

  always @(posedge clk) begin
    if (cs_valid_reg) begin
      out_node_reg <= cs_node_reg;
      out_x_greater_reg <= !difference[DIFF_W-1] && (difference != {DIFF_W{1'b0}});
      out_equal_reg <= (difference == {DIFF_W{1'b0}});
    end
  end

  genvar resolve_node;
  generate
    for (resolve_node = 0; resolve_node < NODES; resolve_node = resolve_node + 1) begin : g_resolve
      assign node_resolve[resolve_node] = out_valid_reg && (out_node_reg == resolve_node);
    end
  endgenerate

  assign resolve_x_greater = out_valid_reg && out_x_greater_reg;
  assign resolve_equal = out_valid_reg && out_equal_reg;
  assign accept = issue;

endmodule
