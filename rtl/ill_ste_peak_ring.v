// Peak neighbour row ring

`include "ill_ste_defs.vh"

module ill_ste_peak_ring #(
    parameter SLOT_W = 2,
    parameter KTAG_W = 3
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire write_valid,
    input wire write_row_first,
    input wire [SLOT_W-1:0] write_slot,
    input wire [5:0] write_quad,
    input wire [KTAG_W-1:0] write_ktag,
    input wire [`ILL_LAG_L_W-1:0] write_lag_l,
    input wire [4*2*`ILL_ACC_W-1:0] write_data,
    input wire read_valid,
    input wire [SLOT_W-1:0] read_slot,
    input wire [`ILL_LAG_A_W-1:0] read_offset,
    input wire [KTAG_W-1:0] read_ktag,
    input wire [`ILL_LAG_L_W-1:0] read_lag_l,
    output wire [2*`ILL_ACC_W-1:0] read_data,
    output wire read_tag_match
);

  // A row holds up to 129 lags. Lags 0 to 127 of every slot sit in the RAM,
  // four to a word, and lag 128 sits in a flop beside it.
  localparam SLOTS = 1 << SLOT_W;
  localparam ENTRY_W = 2 * `ILL_ACC_W;
  localparam QUAD_LAGS = `ILL_PEAK_LAGS_PER_CYCLE;
  localparam WORD_W = QUAD_LAGS * ENTRY_W;
  localparam QUAD_W = 6;
  localparam ROW_QUADS = 32;
  localparam ROW_QUAD_W = 5;
  localparam DEPTH = SLOTS * ROW_QUADS;
  localparam ADDR_W = SLOT_W + ROW_QUAD_W;
  localparam TAG_W = 1 + KTAG_W + `ILL_LAG_L_W;
  localparam [QUAD_W-1:0] SIDE_QUAD = ROW_QUADS;

  reg [TAG_W-1:0] tag_reg[0:SLOTS-1];
  reg [ENTRY_W-1:0] side_reg[0:SLOTS-1];
  reg [ENTRY_W-1:0] side_read_reg;
  reg read_side_reg;
  reg [1:0] read_lane_reg;
  reg read_tag_match_reg;
  integer slot;

  wire [WORD_W-1:0] ram_rdata;
  wire ram_write = write_valid && (write_quad < SIDE_QUAD);
  wire side_write = write_valid && (write_quad == SIDE_QUAD);
  wire read_side = read_offset[`ILL_LAG_A_W-1];
  wire [ADDR_W-1:0] write_addr = {write_slot, write_quad[ROW_QUAD_W-1:0]};
  wire [ADDR_W-1:0] read_addr = {read_slot, read_offset[ROW_QUAD_W+1:2]};

  // Tag the slot with its kernel and lateral lag
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        tag_reg[slot] <= {TAG_W{1'b0}};
      end
    end else if (write_valid && write_row_first) begin
      tag_reg[write_slot] <= {1'b1, write_ktag, write_lag_l};
    end
  end

  // Keep the last lag of each row
  always @(posedge clk) begin
    if (side_write) begin
      side_reg[write_slot] <= write_data[ENTRY_W-1:0];
    end
  end

  // Register the read selection
  always @(posedge clk) begin
    if (read_valid) begin
      side_read_reg <= side_reg[read_slot];
      read_side_reg <= read_side;
      read_lane_reg <= read_offset[1:0];
      read_tag_match_reg <= (tag_reg[read_slot] == {1'b1, read_ktag, read_lag_l});
    end
  end

  ill_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .we(ram_write),
      .waddr(write_addr),
      .wdata(write_data),
      .re(read_valid && !read_side),
      .raddr(read_addr),
      .rdata(ram_rdata)
  );

  assign read_data = read_side_reg ? side_read_reg : ram_rdata[read_lane_reg*ENTRY_W+:ENTRY_W];
  assign read_tag_match = read_tag_match_reg;

endmodule
