// Pyramid filter tile writer

`include "ill_ste_defs.vh"

module ill_ste_pyramid_writer (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    input wire s_last,
    input wire s_fill_last,
    input wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] s_data,
    input wire fill_search,
    input wire fill_half,
    input wire [`ILL_PITCH_W-1:0] fill_pitch,
    output wire fill_pop,
    output wire m_tile_wr_valid,
    output wire m_tile_wr_search,
    output wire m_tile_wr_half,
    output wire [`ILL_SEARCH_ADDR_W-1:0] m_tile_wr_addr,
    output wire [`ILL_WORD_W-1:0] m_tile_wr_data,
    output wire fill_done,
    output wire fill_done_search,
    output wire fill_done_half
);

  // Widths
  localparam VECTOR_W = `ILL_BEAT_SAMPLES * `ILL_SAMPLE_W;
  localparam WORD_W = `ILL_WORD_W;
  localparam ADDR_W = `ILL_SEARCH_ADDR_W;
  localparam PITCH_W = `ILL_PITCH_W;
  localparam INDEX_W = PITCH_W + 1;

  // Position in the fill
  reg [INDEX_W-1:0] vector_reg;
  reg [ADDR_W-1:0] line_base_reg;
  reg [VECTOR_W-1:0] low_reg;

  // Tile write and completion
  reg wr_valid_reg;
  reg wr_search_reg;
  reg wr_half_reg;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [WORD_W-1:0] wr_data_reg;
  reg finished_reg;
  reg done_reg;
  reg done_search_reg;
  reg done_half_reg;

  wire [INDEX_W-1:0] line_vectors = {fill_pitch, 1'b0};
  wire in_line = (vector_reg < line_vectors);
  wire store_low = s_valid && in_line && !vector_reg[0];
  wire store_word = s_valid && in_line && vector_reg[0];
  wire fill_end = s_valid && s_last && s_fill_last;

  // The word index is the vector index halved, and a line never has more
  // words than the address space.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PITCH_W-1:0] word = vector_reg[INDEX_W-1:1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Count vectors in the line and step the line base by the pitch
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      vector_reg <= {INDEX_W{1'b0}};
      line_base_reg <= {ADDR_W{1'b0}};
    end else if (s_valid) begin
      if (s_last) begin
        vector_reg <= {INDEX_W{1'b0}};
        line_base_reg <= s_fill_last ? {ADDR_W{1'b0}} : line_base_reg + fill_pitch[ADDR_W-1:0];
      end else if (in_line) begin
        vector_reg <= vector_reg + 1'b1;
      end
    end
  end

  // Hold the low half of a word
  always @(posedge clk) begin
    if (store_low) begin
      low_reg <= s_data;
    end
  end

  // Register the tile write
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= store_word;
    end
  end

  always @(posedge clk) begin
    if (store_word) begin
      wr_search_reg <= fill_search;
      wr_half_reg   <= fill_half;
      wr_addr_reg   <= line_base_reg + word[ADDR_W-1:0];
      wr_data_reg   <= {s_data, low_reg};
    end
  end

  // Report the fill a cycle after its last write
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      finished_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      finished_reg <= fill_end;
      done_reg <= finished_reg;
    end
  end

  always @(posedge clk) begin
    if (fill_end) begin
      done_search_reg <= fill_search;
      done_half_reg   <= fill_half;
    end
  end

  assign fill_pop = fill_end;
  assign m_tile_wr_valid = wr_valid_reg && aresetn;
  assign m_tile_wr_search = wr_search_reg;
  assign m_tile_wr_half = wr_half_reg;
  assign m_tile_wr_addr = wr_addr_reg;
  assign m_tile_wr_data = wr_data_reg;
  assign fill_done = done_reg && aresetn;
  assign fill_done_search = done_search_reg;
  assign fill_done_half = done_half_reg;

endmodule
