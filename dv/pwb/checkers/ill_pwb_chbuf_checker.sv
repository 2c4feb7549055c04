// Channel buffer checker

`include "ill_pwb_defs.vh"

module ill_pwb_chbuf_checker (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic chw_valid,
    input logic chw_half,
    input logic [`ILL_PWB_CHANNEL_W-1:0] chw_channel,
    input logic [`ILL_PWB_WORD_IDX_W-1:0] chw_word,
    input logic rd_half,
    input logic [`ILL_PWB_BANKS-1:0] rd_en,
    input logic [`ILL_PWB_BANKS*`ILL_PWB_BANK_ADDR_W-1:0] rd_addr,
    input logic [1:0] half_filled,
    input logic [1:0] half_release,

    // Samples per channel, for the words that hold recorded samples
    input logic [`ILL_PWB_SAMPLES_W-1:0] samples,

    // Passes in the order the array runs them, for the window each half holds
    input logic pass_valid,
    input logic pass_ready,
    input logic [`ILL_PWB_PD_W-1:0] pass_data,

    // Words the array's window stage needs for the row it takes
    input logic row_go,
    input logic row_start,
    input logic [`ILL_PWB_CHANNELS*`ILL_PWB_TAPS_WORD_W-1:0] row_target,
    input logic [`ILL_PWB_CHANNELS*2-1:0] row_need
);

  localparam int CHANNELS = `ILL_PWB_CHANNELS;
  localparam int BANKS = `ILL_PWB_BANKS;
  localparam int WORD_W = `ILL_PWB_TAPS_WORD_W;
  localparam int ADDR_W = `ILL_PWB_BANK_ADDR_W;
  localparam int HALF_WORDS = `ILL_PWB_CHAN_WORDS;
  localparam int KIDX_W = `ILL_PWB_KIDX_W;
  localparam int SAMPLE_BITS = $clog2(`ILL_PWB_WORD_SAMPLES);
  localparam int WORD_SAMPLES = `ILL_PWB_WORD_SAMPLES;
  localparam int PASSES_HELD = 16;

  logic [BANKS-1:0] written;
  logic [KIDX_W-1:0] pass_klo[PASSES_HELD];
  int pass_write_reg;
  int pass_read_reg;
  logic klo_known_reg;
  logic signed [KIDX_W-1:0] klo_reg;

  // Bank the fill writes in this cycle
  always_comb begin
    written = '0;
    if (chw_valid) begin
      written[int'(chw_channel)%BANKS] = 1'b1;
    end
  end

  // Queue the passes, and take each one's first sample at its start
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pass_write_reg <= 0;
      pass_read_reg  <= 0;
      klo_known_reg  <= 1'b0;
    end else begin
      if (pass_valid && pass_ready) begin
        pass_klo[pass_write_reg%PASSES_HELD] <= pass_data[`ILL_PWB_PD_KLO];
        pass_write_reg <= pass_write_reg + 1;
      end
      if (row_start) begin
        klo_known_reg <= (pass_read_reg != pass_write_reg);
        klo_reg <= pass_klo[pass_read_reg%PASSES_HELD];
        if (pass_read_reg != pass_write_reg) begin
          pass_read_reg <= pass_read_reg + 1;
        end
      end
    end
  end

  // Find needed words outside the half that hold a recorded sample. The
  // taps read zero for the other samples, whatever word they fetch.
  function automatic logic word_outside(input logic signed [WORD_W-1:0] word,
                                        input logic signed [KIDX_W-1:0] klo,
                                        input logic [`ILL_PWB_SAMPLES_W-1:0] length);
    logic signed [WORD_W:0] offset;
    logic recorded;
    offset   = {word[WORD_W-1], word} - {klo[KIDX_W-1], klo[KIDX_W-1:SAMPLE_BITS]};
    recorded = (word >= 0) && (int'(word) * WORD_SAMPLES < int'(length));
    return recorded && ((offset < 0) || (offset >= HALF_WORDS));
  endfunction

  logic [CHANNELS-1:0] outside;
  logic write_known;
  logic read_known;

  logic [`ILL_PWB_CHANNEL_W+`ILL_PWB_WORD_IDX_W:0] write_place;

  assign write_place = {chw_half, chw_channel, chw_word};
  assign write_known = !$isunknown(chw_valid) && (!chw_valid || !$isunknown(write_place));
  assign read_known  = !$isunknown(rd_en) && (rd_en == '0 || !$isunknown({rd_half, rd_addr}));

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic signed [WORD_W-1:0] word;
      word = row_target[channel*WORD_W+:WORD_W];
      outside[channel] = (row_need[2*channel] && word_outside(word, klo_reg, samples)) ||
          (row_need[2*channel+1] && word_outside(word + 1'b1, klo_reg, samples));
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn || job_flush);

  // The single-port banks cannot write and read in one cycle
  no_bank_conflict :
  assert property (!(chw_valid && (chw_half == rd_half) && |(written & rd_en)))
  else $error("channel buffer: fill write and read meet in half %0d", chw_half);

  // Fills write only halves the array does not own: the sequencer clears a
  // half's filled bit only after the array released it
  fill_owned_half :
  assert property (chw_valid |-> !half_filled[chw_half])
  else $error("channel buffer: fill write into half %0d while its band is being read", chw_half);

  // Reads only of filled halves
  read_filled :
  assert property (|rd_en |-> half_filled[rd_half])
  else $error("channel buffer: read of half %0d, which is not filled", rd_half);

  // The array releases a half only after its last read, and no fill write meets a word of the
  // half still on the bank outputs from the cycle before
  read_before_release :
  assert property (|rd_en |-> !half_release[rd_half])
  else $error("channel buffer: read of half %0d in the cycle of its release", $sampled(rd_half));

  write_after_read_landed :
  assert property (|rd_en |=> !(chw_valid && (chw_half == $past(rd_half))))
  else
    $error(
        "channel buffer: fill write into half %0d in the cycle after its read", $sampled(chw_half)
    );

  controls_known :
  assert property (write_known && read_known)
  else $error("channel buffer: a control input is unknown");

  // The passes reach the array in the order they were issued
  pass_known :
  assert property (row_start |-> pass_read_reg != pass_write_reg)
  else $error("channel buffer: a pass started with no pass descriptor issued for it");

  // Every in-aperture tap reads its recorded samples within its half's
  // samples klo_c to klo_c + 511
  taps_in_half :
  assert property (row_go && klo_known_reg |-> outside == '0)
  else
    $error(
        "channel buffer: in-aperture taps of channels %h read recorded samples outside their half",
        outside
    );

endmodule
