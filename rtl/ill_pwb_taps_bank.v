// Beamformer window fetches of one buffer bank

`include "ill_pwb_defs.vh"

module ill_pwb_taps_bank (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire open,
    input wire enable,
    input wire [`ILL_PWB_TAPS_BANK_CHANNELS-1:0] request_valid,
    input wire [`ILL_PWB_TAPS_BANK_CHANNELS-1:0] request_high,
    input wire [`ILL_PWB_TAPS_BANK_CHANNELS*`ILL_PWB_WORD_IDX_W-1:0] request_word,
    input wire [`ILL_PWB_TAPS_BANK_CHANNELS-1:0] seek,
    output wire [`ILL_PWB_TAPS_BANK_CHANNELS-1:0] grant,
    output wire rd_en,
    output wire [`ILL_PWB_BANK_ADDR_W-1:0] rd_addr,
    output wire [`ILL_PWB_TAPS_BANK_CHANNELS-1:0] land_valid,
    output wire [1:0] land_word
);

  localparam CHANNELS = `ILL_PWB_TAPS_BANK_CHANNELS;
  localparam INDEX_W = $clog2(CHANNELS);
  localparam WORD_IDX_W = `ILL_PWB_WORD_IDX_W;
  localparam ADDR_W = `ILL_PWB_BANK_ADDR_W;

  reg [INDEX_W-1:0] pointer_reg;
  reg issue_valid_reg;
  reg [INDEX_W-1:0] issue_channel_reg;
  reg [ADDR_W-1:0] issue_addr_reg;
  reg land_valid_reg;
  reg [INDEX_W-1:0] land_channel_reg;
  reg [1:0] land_word_reg;

  reg [INDEX_W-1:0] pick;
  reg found;
  reg [INDEX_W-1:0] candidate;
  integer offset;

  // Pick round robin, channels whose row waits on the word first
  wire [CHANNELS-1:0] high = request_valid & request_high;
  wire [CHANNELS-1:0] eligible = (|high) ? high : request_valid;

  always @(*) begin
    pick  = pointer_reg;
    found = 1'b0;
    for (offset = 0; offset < CHANNELS; offset = offset + 1) begin
      candidate = pointer_reg + offset[INDEX_W-1:0];
      if (!found && eligible[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  wire take = enable && found;
  wire [WORD_IDX_W-1:0] word = request_word[pick*WORD_IDX_W+:WORD_IDX_W];

  assign grant = take ? ({{(CHANNELS - 1) {1'b0}}, 1'b1} << pick) : {CHANNELS{1'b0}};

  // Issue the read, then land its word. A channel that seeks drops its
  // words still in flight, and a closed pass drops every one.
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      pointer_reg <= {INDEX_W{1'b0}};
      issue_valid_reg <= 1'b0;
      land_valid_reg <= 1'b0;
    end else begin
      if (take) begin
        pointer_reg <= pick + 1'b1;
      end
      issue_valid_reg <= take && !seek[pick];
      land_valid_reg  <= issue_valid_reg && open && !seek[issue_channel_reg];
    end
  end

  always @(posedge aclk) begin
    issue_channel_reg <= pick;
    issue_addr_reg <= {pick, word};
    land_channel_reg <= issue_channel_reg;
    land_word_reg <= issue_addr_reg[1:0];
  end

  assign rd_en = issue_valid_reg && open;
  assign rd_addr = issue_addr_reg;
  assign land_valid = land_valid_reg ?
      ({{(CHANNELS - 1) {1'b0}}, 1'b1} << land_channel_reg) : {CHANNELS{1'b0}};
  assign land_word = land_word_reg;

endmodule
