// Single-port RAM wrapper

module ill_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 128
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;

  // Storage kinds
  localparam STORE_FLOPS = 0;
  localparam STORE_2048X39 = 1;
  localparam STORE_256X256 = 2;
  localparam STORE_64X256 = 3;
  localparam STORE_UNSUPPORTED = 4;

  localparam STORE =
      (WIDTH * DEPTH <= FLOP_MAX_BITS) ? STORE_FLOPS :
      ((WIDTH <= 39) && (DEPTH % 2048 == 0)) ? STORE_2048X39 :
      (DEPTH % 256 == 0) ? STORE_256X256 :
      (DEPTH == 64) ? STORE_64X256 :
      STORE_UNSUPPORTED;

  // Tile geometry
  localparam TILE_WIDTH = (STORE == STORE_2048X39) ? 39 : 256;
  localparam TILE_DEPTH = (STORE == STORE_2048X39) ? 2048 : (STORE == STORE_256X256) ? 256 : 64;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_WIDTH = COLUMNS * TILE_WIDTH;
  localparam BANK_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;

  generate
    if (STORE == STORE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write, or read into the held output
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else if (STORE == STORE_UNSUPPORTED) begin : g_unsupported
      // No macro tiles this size, so stop elaboration here rather than
      // build storage that cannot be placed.
      ill_ram_sp_size_not_supported u_size_not_supported ();

    end else begin : g_macros
      reg [ROW_WIDTH-1:0] wdata_padded;
      wire [ROWS*ROW_WIDTH-1:0] rdata_rows;
      wire [ROWS-1:0] row_ce;
      genvar row;
      genvar column;

      // Pad write data to whole tiles
      always @(*) begin
        wdata_padded = {ROW_WIDTH{1'b0}};
        wdata_padded[WIDTH-1:0] = wdata;
      end

      if (ROWS == 1) begin : g_one_row
        assign row_ce = ce;
        assign rdata  = rdata_rows[WIDTH-1:0];

        // Padding bits of the single row are never read.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ROW_WIDTH-1:0] unused_rdata = rdata_rows;
        /* verilator lint_on UNUSEDSIGNAL */

      end else begin : g_banked
        wire [BANK_W-1:0] bank = addr[ADDR_W-1:TILE_ADDR_W];
        reg [BANK_W-1:0] read_bank_reg;
        wire [ROW_WIDTH-1:0] rdata_selected;

        // Enable the addressed row
        for (row = 0; row < ROWS; row = row + 1) begin : g_row_ce
          assign row_ce[row] = ce && (bank == row);
        end

        // Remember which row was read
        always @(posedge clk) begin
          if (ce && !we) begin
            read_bank_reg <= bank;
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
          if (STORE == STORE_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(we),
                .addr_in(addr[TILE_ADDR_W-1:0]),
                .wd_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_rows[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (STORE == STORE_256X256) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(we),
                .addr_in(addr[TILE_ADDR_W-1:0]),
                .wd_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_rows[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(we),
                .addr_in(addr[TILE_ADDR_W-1:0]),
                .wd_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(rdata_rows[row*ROW_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
