// Tile buffer checker

`include "ill_ste_defs.vh"

module ill_ste_tilebuf_checker (
    input logic aclk,
    input logic aresetn,
    input logic s_tile_wr_valid,
    input logic s_tile_wr_search,
    input logic s_tile_wr_half,
    input logic [`ILL_SEARCH_ADDR_W-1:0] s_tile_wr_addr,
    input logic tile_rd_valid,
    input logic tile_rd_advance,
    input logic tile_rd_half,
    input logic [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr,
    input logic [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr,
    input logic [`ILL_SEARCH_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_search_data,
    input logic [`ILL_REF_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_ref_data
);

  localparam int SEARCH_BANKS = `ILL_SEARCH_BANKS;
  localparam int REF_BANKS = `ILL_REF_BANKS;

  // Banks touched by the write and by the read in this cycle
  logic [SEARCH_BANKS-1:0] search_written;
  logic [SEARCH_BANKS-1:0] search_read;
  logic [REF_BANKS-1:0] ref_written;
  logic [REF_BANKS-1:0] ref_read;
  logic same_half;

  always_comb begin
    search_written = '0;
    search_read = '0;
    ref_written = '0;
    ref_read = '0;
    if (s_tile_wr_valid && s_tile_wr_search) begin
      search_written[int'(s_tile_wr_addr)%SEARCH_BANKS] = 1'b1;
    end
    if (s_tile_wr_valid && !s_tile_wr_search) begin
      ref_written[int'(s_tile_wr_addr)%REF_BANKS] = 1'b1;
    end
    if (tile_rd_valid && tile_rd_advance) begin
      for (int word = 0; word < `ILL_SEARCH_READ_WORDS; word++) begin
        search_read[(int'(tile_rd_search_addr)+word)%SEARCH_BANKS] = 1'b1;
      end
      for (int word = 0; word < `ILL_REF_READ_WORDS; word++) begin
        ref_read[(int'(tile_rd_ref_addr)+word)%REF_BANKS] = 1'b1;
      end
    end
  end

  assign same_half = (s_tile_wr_half == tile_rd_half);

  // Banks of a read whose words still sit on the macro outputs
  logic pending_valid;
  logic pending_half;
  logic [SEARCH_BANKS-1:0] pending_search;
  logic [REF_BANKS-1:0] pending_ref;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      pending_valid <= 1'b0;
    end else if (tile_rd_advance) begin
      pending_valid <= tile_rd_valid;
      pending_half <= tile_rd_half;
      pending_search <= search_read;
      pending_ref <= ref_read;
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // The single-port banks cannot read and write in one cycle
  no_search_bank_conflict :
  assert property (!(same_half && |(search_written & search_read)))
  else
    $error(
        "%m: search bank read and written at once (write %0d, read %0d)",
        s_tile_wr_addr,
        tile_rd_search_addr
    );

  no_ref_bank_conflict :
  assert property (!(same_half && |(ref_written & ref_read)))
  else
    $error(
        "%m: reference bank read and written at once (write %0d, read %0d)",
        s_tile_wr_addr,
        tile_rd_ref_addr
    );

  // A write may change a macro output before the stalled pipeline takes it
  no_write_under_held_read :
  assert property (!(pending_valid && !tile_rd_advance && (s_tile_wr_half == pending_half)
      && (|(search_written & pending_search) || |(ref_written & pending_ref))))
  else $error("%m: bank written while its read data waits for advance");

  ref_write_range :
  assert property (s_tile_wr_valid && !s_tile_wr_search |-> s_tile_wr_addr < `ILL_REF_WORDS)
  else $error("%m: reference write at %0d", s_tile_wr_addr);

  // Read data holds while the pipeline does
  hold_without_advance :
  assert property (!tile_rd_advance |=> $stable(tile_rd_search_data) && $stable(tile_rd_ref_data))
  else $error("%m: read data changed without advance");

endmodule
