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
    input logic [`ILL_REF_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_ref_data,

    // Ownership at the sequencer and array ports
    input logic job_flush,
    input logic fill_desc_valid,
    input logic [`ILL_FILL_W-1:0] fill_desc_data,
    input logic fill_done,
    input logic fill_done_search,
    input logic fill_done_half,
    input logic kdesc_valid,
    input logic kdesc_ready,
    input logic [`ILL_KD_W-1:0] kdesc_data,
    input logic tile_release,
    input logic tile_release_half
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

  // Follow the owner of each half. The fill holds a half from its reference descriptor to the end
  // of its search fill, and the array from its first kernel descriptor to the release.
  logic [1:0] fill_owns;
  logic [1:0] array_owns;
  logic [1:0] released;
  logic read_take;
  logic read_waiting;
  logic read_waiting_half;
  logic kdesc_take;

  assign read_take  = tile_rd_valid && tile_rd_advance;
  assign kdesc_take = kdesc_valid && kdesc_ready;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      fill_owns  <= 2'b00;
      array_owns <= 2'b00;
      released   <= 2'b00;
    end else begin
      if (fill_desc_valid && !fill_desc_data[`ILL_FILL_SEARCH]) begin
        fill_owns[fill_desc_data[`ILL_FILL_HALF]] <= 1'b1;
      end
      if (fill_done && fill_done_search) begin
        fill_owns[fill_done_half] <= 1'b0;
      end
      if (kdesc_take) begin
        array_owns[kdesc_data[`ILL_KD_HALF]] <= 1'b1;
        released[kdesc_data[`ILL_KD_HALF]]   <= 1'b0;
      end
      if (tile_release) begin
        array_owns[tile_release_half] <= 1'b0;
        released[tile_release_half]   <= 1'b1;
      end
    end
  end

  // The words of a read wait on the bank outputs until the next advancing edge. A flush clears
  // the array's stage valids, so words still waiting then are never used.
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      read_waiting <= 1'b0;
    end else if (tile_rd_advance) begin
      read_waiting <= tile_rd_valid;
      read_waiting_half <= tile_rd_half;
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

  // Half ownership
  one_owner :
  assert property ((fill_owns & array_owns) == 2'b00)
  else $error("%m: fill and array own a half at once (fill %b, array %b)", $sampled(fill_owns), $sampled(array_owns));

  write_to_fill_half :
  assert property (s_tile_wr_valid |-> (fill_owns[s_tile_wr_half] && !array_owns[s_tile_wr_half]))
  else $error("%m: write to half %0d, which the fill does not own", $sampled(s_tile_wr_half));

  read_of_array_half :
  assert property (read_take |-> (array_owns[tile_rd_half] && !fill_owns[tile_rd_half]))
  else $error("%m: read of half %0d, which the array does not own", $sampled(tile_rd_half));

  no_write_under_waiting_read :
  assert property ((s_tile_wr_valid && read_waiting) |-> (s_tile_wr_half != read_waiting_half))
  else $error("%m: half %0d written while its read words wait", $sampled(s_tile_wr_half));

  release_after_last_word :
  assert property (tile_release |-> !(read_waiting && (read_waiting_half == tile_release_half)))
  else $error("%m: half %0d released before its last read word returned", $sampled(tile_release_half));

  release_of_array_half :
  assert property (tile_release |-> array_owns[tile_release_half])
  else $error("%m: release of half %0d, which the array does not own", $sampled(tile_release_half));

  no_read_after_release :
  assert property (read_take |-> !released[tile_rd_half])
  else $error("%m: read of half %0d after its release", $sampled(tile_rd_half));

  // Read data holds while the pipeline does
  hold_without_advance :
  assert property (!tile_rd_advance |=> $stable(tile_rd_search_data) && $stable(tile_rd_ref_data))
  else $error("%m: read data changed without advance");

endmodule
