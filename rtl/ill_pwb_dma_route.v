// Beamformer DMA read router

`include "ill_pwb_defs.vh"

module ill_pwb_dma_route (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_held,
    input wire s_info_valid,
    output wire s_info_ready,
    input wire s_info_fill,
    input wire s_info_empty,
    input wire s_info_half,
    input wire [`ILL_PWB_WORD_IDX_W-1:0] s_info_word,
    input wire s_sample_valid,
    output wire s_sample_ready,
    input wire [`ILL_AXI_DATA_W-1:0] s_sample_data,
    input wire s_sample_last,
    output wire m_desc_beat_valid,
    output wire [`ILL_AXI_DATA_W-1:0] m_desc_beat_data,
    output wire m_desc_beat_last,
    output wire m_chw_valid,
    output wire m_chw_half,
    output wire [`ILL_PWB_CHANNEL_W-1:0] m_chw_channel,
    output wire [`ILL_PWB_WORD_IDX_W-1:0] m_chw_word,
    output wire [`ILL_PWB_WORD_W-1:0] m_chw_data,
    output wire fill_done
);

  // Widths
  localparam BEAT_W = `ILL_AXI_DATA_W;
  localparam WORD_W = `ILL_PWB_WORD_IDX_W;
  localparam CHANNEL_W = `ILL_PWB_CHANNEL_W;
  localparam LAST_CHANNEL_VALUE = `ILL_PWB_CHANNELS - 1;
  localparam [CHANNEL_W-1:0] LAST_CHANNEL = LAST_CHANNEL_VALUE[CHANNEL_W-1:0];

  // Place in the fill
  reg [CHANNEL_W-1:0] channel_reg;
  reg [WORD_W-1:0] word_count_reg;
  reg high_reg;

  // Output registers
  reg chw_valid_reg;
  reg chw_half_reg;
  reg [CHANNEL_W-1:0] chw_channel_reg;
  reg [WORD_W-1:0] chw_word_reg;
  reg [BEAT_W-1:0] low_data_reg;
  reg [BEAT_W-1:0] high_data_reg;
  reg desc_valid_reg;
  reg desc_last_reg;

  // Completion pipeline
  reg done_stage_reg;
  reg fill_done_reg;

  // Route the beat by the oldest request
  wire sample_ready = s_info_valid && !s_info_empty;
  wire sample_take = s_sample_valid && sample_ready;
  wire fill_take = sample_take && s_info_fill;
  wire desc_take = sample_take && !s_info_fill;
  wire empty_take = s_info_valid && s_info_empty;
  wire fill_end = fill_take && s_sample_last && (channel_reg == LAST_CHANNEL);
  wire desc_end = desc_take && s_sample_last;
  wire word_end = fill_take && (high_reg || s_sample_last);

  // Step through beats, words and lines
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      channel_reg <= {CHANNEL_W{1'b0}};
      word_count_reg <= {WORD_W{1'b0}};
      high_reg <= 1'b0;
    end else if (fill_take) begin
      if (s_sample_last) begin
        channel_reg <= channel_reg + 1'b1;
        word_count_reg <= {WORD_W{1'b0}};
        high_reg <= 1'b0;
      end else begin
        if (high_reg) begin
          word_count_reg <= word_count_reg + 1'b1;
        end
        high_reg <= !high_reg;
      end
    end
  end

  // Present words and descriptor beats
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      chw_valid_reg  <= 1'b0;
      desc_valid_reg <= 1'b0;
    end else begin
      chw_valid_reg  <= word_end;
      desc_valid_reg <= desc_take;
    end
  end

  always @(posedge aclk) begin
    if (desc_take || (fill_take && !high_reg)) begin
      low_data_reg <= s_sample_data;
    end
    if (fill_take) begin
      high_data_reg <= high_reg ? s_sample_data : {BEAT_W{1'b0}};
    end
    if (desc_take) begin
      desc_last_reg <= s_sample_last;
    end
    if (word_end) begin
      chw_half_reg <= s_info_half;
      chw_channel_reg <= channel_reg;
      chw_word_reg <= s_info_word + word_count_reg;
    end
  end

  // Signal a fill one cycle after its last word, so that the word is in the
  // buffer before any read of the half can start.
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      done_stage_reg <= 1'b0;
      fill_done_reg  <= 1'b0;
    end else begin
      done_stage_reg <= fill_end || empty_take;
      fill_done_reg  <= done_stage_reg && !error_held;
    end
  end

  // Outputs
  assign s_info_ready = fill_end || desc_end || empty_take;
  assign s_sample_ready = sample_ready && aresetn;
  assign m_desc_beat_valid = desc_valid_reg && aresetn;
  assign m_desc_beat_data = low_data_reg;
  assign m_desc_beat_last = desc_last_reg;
  assign m_chw_valid = chw_valid_reg && aresetn;
  assign m_chw_half = chw_half_reg;
  assign m_chw_channel = chw_channel_reg;
  assign m_chw_word = chw_word_reg;
  assign m_chw_data = {high_data_reg, low_data_reg};
  assign fill_done = fill_done_reg && aresetn;

endmodule
