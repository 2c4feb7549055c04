// Reference and search tile buffers

`include "ill_ste_defs.vh"

module ill_ste_tilebuf (
    input wire aclk,
    input wire aresetn,
    input wire s_tile_wr_valid,
    input wire s_tile_wr_search,
    input wire s_tile_wr_half,
    input wire [`ILL_SEARCH_ADDR_W-1:0] s_tile_wr_addr,
    input wire [`ILL_WORD_W-1:0] s_tile_wr_data,
    input wire tile_rd_valid,
    input wire tile_rd_advance,
    input wire tile_rd_half,
    input wire [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr,
    input wire [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr,
    output wire [`ILL_SEARCH_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_search_data,
    output wire [`ILL_REF_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_ref_data
);

  // Widths
  localparam WORD_W = `ILL_WORD_W;
  localparam SEARCH_ADDR_W = `ILL_SEARCH_ADDR_W;
  localparam REF_ADDR_W = `ILL_REF_ADDR_W;
  localparam SEARCH_BANKS = `ILL_SEARCH_BANKS;
  localparam REF_BANKS = `ILL_REF_BANKS;
  localparam SEARCH_READ_WORDS = `ILL_SEARCH_READ_WORDS;
  localparam REF_READ_WORDS = `ILL_REF_READ_WORDS;
  localparam SEARCH_BANK_W = $clog2(SEARCH_BANKS);
  localparam REF_BANK_W = $clog2(REF_BANKS);
  localparam ROW_W = SEARCH_ADDR_W - SEARCH_BANK_W;
  localparam BANK_DEPTH = 1 << ROW_W;
  localparam HALVES = 2;

  // Read pipeline: the macro read, then the bank rotation
  reg read_valid_reg;
  reg read_half_reg;
  reg [SEARCH_BANK_W-1:0] search_bank_reg;
  reg [REF_BANK_W-1:0] ref_bank_reg;
  reg [SEARCH_READ_WORDS*WORD_W-1:0] search_data_reg;
  reg [REF_READ_WORDS*WORD_W-1:0] ref_data_reg;

  wire read_take = tile_rd_valid && tile_rd_advance;

  wire [ROW_W-1:0] write_search_row = s_tile_wr_addr[SEARCH_ADDR_W-1:SEARCH_BANK_W];
  wire [SEARCH_BANK_W-1:0] write_search_bank = s_tile_wr_addr[SEARCH_BANK_W-1:0];
  wire [ROW_W-1:0] write_ref_row = s_tile_wr_addr[REF_ADDR_W-1:REF_BANK_W];
  wire [REF_BANK_W-1:0] write_ref_bank = s_tile_wr_addr[REF_BANK_W-1:0];
  wire [ROW_W-1:0] read_search_row = tile_rd_search_addr[SEARCH_ADDR_W-1:SEARCH_BANK_W];
  wire [SEARCH_BANK_W-1:0] read_search_bank = tile_rd_search_addr[SEARCH_BANK_W-1:0];
  wire [ROW_W-1:0] read_ref_row = tile_rd_ref_addr[REF_ADDR_W-1:REF_BANK_W];
  wire [REF_BANK_W-1:0] read_ref_bank = tile_rd_ref_addr[REF_BANK_W-1:0];

  // Banks below the start hold the word one row on
  wire [SEARCH_BANKS-1:0] search_wrap = ~({SEARCH_BANKS{1'b1}} << read_search_bank);
  wire [REF_BANKS-1:0] ref_wrap = ~({REF_BANKS{1'b1}} << read_ref_bank);

  // Bank outputs of both halves
  wire [HALVES*SEARCH_BANKS*WORD_W-1:0] search_bank_data;
  wire [HALVES*REF_BANKS*WORD_W-1:0] ref_bank_data;

  genvar half;
  genvar bank;
  genvar word;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam HALF_INDEX = (half == 1);

      // Search banks by word address mod 4
      for (bank = 0; bank < SEARCH_BANKS; bank = bank + 1) begin : g_search
        localparam [SEARCH_BANK_W-1:0] BANK_INDEX = bank;
        localparam [SEARCH_BANK_W-1:0] IDLE_START = BANK_INDEX - SEARCH_READ_WORDS[SEARCH_BANK_W-1:0];

        wire wrap = search_wrap[bank];
        wire write_hit = s_tile_wr_valid && s_tile_wr_search && (s_tile_wr_half == HALF_INDEX)
            && (write_search_bank == BANK_INDEX);

        // Leave the bank three words past the start idle
        wire read_hit = read_take && (tile_rd_half == HALF_INDEX) && (read_search_bank != IDLE_START);
        wire [ROW_W-1:0] read_row = read_search_row + {{(ROW_W - 1) {1'b0}}, wrap};

        ill_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk(aclk),
            .ce(write_hit || read_hit),
            .we(write_hit),
            .addr(write_hit ? write_search_row : read_row),
            .wdata(s_tile_wr_data),
            .rdata(search_bank_data[(half*SEARCH_BANKS+bank)*WORD_W+:WORD_W])
        );
      end

      // Reference banks by word address mod 2
      for (bank = 0; bank < REF_BANKS; bank = bank + 1) begin : g_ref
        localparam [REF_BANK_W-1:0] BANK_INDEX = bank;

        wire wrap = ref_wrap[bank];
        wire write_hit = s_tile_wr_valid && !s_tile_wr_search && (s_tile_wr_half == HALF_INDEX)
            && (write_ref_bank == BANK_INDEX);
        wire read_hit = read_take && (tile_rd_half == HALF_INDEX);
        wire [ROW_W-1:0] read_row = read_ref_row + {{(ROW_W - 1) {1'b0}}, wrap};

        ill_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk(aclk),
            .ce(write_hit || read_hit),
            .we(write_hit),
            .addr(write_hit ? write_ref_row : read_row),
            .wdata(s_tile_wr_data),
            .rdata(ref_bank_data[(half*REF_BANKS+bank)*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // Remember the half and start bank of the read
  always @(posedge aclk) begin
    if (!aresetn) begin
      read_valid_reg <= 1'b0;
    end else if (tile_rd_advance) begin
      read_valid_reg <= tile_rd_valid;
    end
  end

  always @(posedge aclk) begin
    if (read_take) begin
      read_half_reg <= tile_rd_half;
      search_bank_reg <= read_search_bank;
      ref_bank_reg <= read_ref_bank;
    end
  end

  // Rotate the banks into word order
  wire rotate = tile_rd_advance && read_valid_reg;
  wire [SEARCH_BANKS*WORD_W-1:0] search_half_data = read_half_reg ?
      search_bank_data[SEARCH_BANKS*WORD_W+:SEARCH_BANKS*WORD_W] :
      search_bank_data[0+:SEARCH_BANKS*WORD_W];
  wire [REF_BANKS*WORD_W-1:0] ref_half_data = read_half_reg ?
      ref_bank_data[REF_BANKS*WORD_W+:REF_BANKS*WORD_W] :
      ref_bank_data[0+:REF_BANKS*WORD_W];

  generate
    for (word = 0; word < SEARCH_READ_WORDS; word = word + 1) begin : g_search_word
      localparam [SEARCH_BANK_W-1:0] WORD_INDEX = word;
      wire [SEARCH_BANK_W-1:0] source = search_bank_reg + WORD_INDEX;

      always @(posedge aclk) begin
        if (rotate) begin
          search_data_reg[word*WORD_W+:WORD_W] <= search_half_data[source*WORD_W+:WORD_W];
        end
      end
    end

    for (word = 0; word < REF_READ_WORDS; word = word + 1) begin : g_ref_word
      localparam [REF_BANK_W-1:0] WORD_INDEX = word;
      wire [REF_BANK_W-1:0] source = ref_bank_reg + WORD_INDEX;

      always @(posedge aclk) begin
        if (rotate) begin
          ref_data_reg[word*WORD_W+:WORD_W] <= ref_half_data[source*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  assign tile_rd_search_data = search_data_reg;
  assign tile_rd_ref_data = ref_data_reg;

endmodule
