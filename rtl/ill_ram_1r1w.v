// One-read one-write RAM wrapper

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

  // A read of the address written in the same cycle returns the old word.

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;

  // Storage kinds
  localparam STORE_FLOPS = 0;
  localparam STORE_128X64 = 1;
  localparam STORE_64X64 = 2;
  localparam STORE_UNSUPPORTED = 3;

  localparam STORE =
      (WIDTH * DEPTH <= FLOP_MAX_BITS) ? STORE_FLOPS :
      (DEPTH % 128 == 0) ? STORE_128X64 :
      (DEPTH % 64 == 0) ? STORE_64X64 :
      STORE_UNSUPPORTED;

  // Tile geometry
  localparam TILE_WIDTH = 64;
  localparam TILE_DEPTH = (STORE == STORE_128X64) ? 128 : 64;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_WIDTH = COLUMNS * TILE_WIDTH;
  localparam BANK_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;

  generate
    if (STORE == STORE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write
      always @(posedge clk) begin
        if (we) begin
          mem_reg[waddr] <= wdata;
        end
      end

      // Read into the held output
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;

    end else if (STORE == STORE_UNSUPPORTED) begin : g_unsupported
      // No register file tiles this depth, so stop elaboration here rather
      // than build storage that cannot be placed.
      ill_ram_1r1w_size_not_supported u_size_not_supported ();

    end else begin : g_macros
      reg [ROW_WIDTH-1:0] wdata_padded;
      wire [ROWS*ROW_WIDTH-1:0] rdata_rows;
      wire [ROWS-1:0] row_we;
      wire [ROWS-1:0] row_re;
      genvar row;
      genvar column;

      // Pad write data to whole tiles
      always @(*) begin
        wdata_padded = {ROW_WIDTH{1'b0}};
        wdata_padded[WIDTH-1:0] = wdata;
      end

      if (ROWS == 1) begin : g_one_row
        assign row_we = we;
        assign row_re = re;
        assign rdata  = rdata_rows[WIDTH-1:0];

        // Padding bits of the single row are never read.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ROW_WIDTH-1:0] unused_rdata = rdata_rows;
        /* verilator lint_on UNUSEDSIGNAL */

      end else begin : g_banked
        wire [BANK_W-1:0] write_bank = waddr[ADDR_W-1:TILE_ADDR_W];
        wire [BANK_W-1:0] read_bank = raddr[ADDR_W-1:TILE_ADDR_W];
        reg [BANK_W-1:0] read_bank_reg;
        wire [ROW_WIDTH-1:0] rdata_selected;

        // Enable the addressed rows
        for (row = 0; row < ROWS; row = row + 1) begin : g_row_enable
          assign row_we[row] = we && (write_bank == row);
          assign row_re[row] = re && (read_bank == row);
        end

        // Remember which row was read
        always @(posedge clk) begin
          if (re) begin
            read_bank_reg <= read_bank;
          end
        end

        // Select the row that was read
        assign rdata_selected = rdata_rows[read_bank_reg*ROW_WIDTH+:ROW_WIDTH];
        assign rdata = rdata_selected[WIDTH-1:0];

        // Padding bits of the selected row are never read.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ROW_WIDTH-1:0] unused_rdata = rdata_selected;
        /* verilator lint_on UNUSEDSIGNAL */
      end

      // Place the tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (STORE == STORE_128X64) begin : g_128x64
            fakeregfile_128x64 u_regfile (
                .rclk(clk),
                .ren_in(row_re[row]),
                .raddr_in(raddr[TILE_ADDR_W-1:0]),
                .rdata_out(rdata_rows[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH]),
                .wclk(clk),
                .wen_in(row_we[row]),
                .waddr_in(waddr[TILE_ADDR_W-1:0]),
                .wdata_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_regfile (
                .rclk(clk),
                .ren_in(row_re[row]),
                .raddr_in(raddr[TILE_ADDR_W-1:0]),
                .rdata_out(rdata_rows[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH]),
                .wclk(clk),
                .wen_in(row_we[row]),
                .waddr_in(waddr[TILE_ADDR_W-1:0]),
                .wdata_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
        end
      end
    end
  endgenerate

endmodule
