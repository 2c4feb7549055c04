// Beamformer DMA read requests

`include "ill_pwb_defs.vh"

module ill_pwb_dma_request (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_held,
    input wire s_desc_valid,
    output wire s_desc_ready,
    input wire [`ILL_ADDR_W-1:0] s_desc_addr,
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`ILL_PWB_FD_W-1:0] s_fill_data,
    output wire m_rd_desc_valid,
    input wire m_rd_desc_ready,
    output wire [`ILL_RDD_W-1:0] m_rd_desc_data,
    output wire m_info_valid,
    input wire m_info_ready,
    output wire m_info_fill,
    output wire m_info_empty,
    output wire m_info_half,
    output wire [`ILL_PWB_WORD_IDX_W-1:0] m_info_word
);

  // Widths
  localparam WORD_SHIFT = $clog2(`ILL_PWB_WORD_SAMPLES);
  localparam WORD_W = `ILL_PWB_WORD_IDX_W;
  localparam COUNT_W = `ILL_PWB_FD_COUNT_W;
  localparam BYTES_PAD = `ILL_RDD_BYTES_W - COUNT_W - 1;
  localparam INFO_W = WORD_W + 3;
  localparam INFO_DEPTH = 4;
  localparam INFO_COUNT_W = $clog2(INFO_DEPTH + 1);
  localparam [`ILL_RDD_BYTES_W-1:0] DESC_BYTES = `ILL_PWB_DESC_BYTES;
  localparam [`ILL_RDD_LINES_W-1:0] DESC_LINES = 1;
  localparam [`ILL_RDD_LINES_W-1:0] FILL_LINES = `ILL_PWB_CHANNELS;

  reg rd_valid_reg;
  reg [`ILL_RDD_W-1:0] rd_data_reg;
  reg fill_waiting_reg;

  wire info_ready;
  wire [INFO_W-1:0] info_data;
  wire [INFO_COUNT_W-1:0] info_count;

  // Fill fields
  wire fill_empty = s_fill_data[`ILL_PWB_FD_EMPTY];
  wire [COUNT_W-1:0] fill_count = s_fill_data[`ILL_PWB_FD_COUNT];
  wire [`ILL_PWB_SAMPLES_W-1:0] fill_kstart = s_fill_data[`ILL_PWB_FD_KSTART];
  wire [WORD_W-1:0] fill_word = fill_kstart[WORD_SHIFT+:WORD_W];
  wire [`ILL_RDD_BYTES_W-1:0] fill_bytes = {{BYTES_PAD{1'b0}}, fill_count, 1'b0};

  // Take requests in arrival order, the descriptor first when both arrive together
  wire slot_free = !rd_valid_reg || m_rd_desc_ready;
  wire open = aresetn && !error_held && info_ready;
  wire choose_fill = s_fill_valid && (!s_desc_valid || fill_waiting_reg);
  wire fill_ready = open && choose_fill && (fill_empty || slot_free);
  wire desc_ready = open && !choose_fill && slot_free;
  wire fill_take = s_fill_valid && fill_ready;
  wire desc_take = s_desc_valid && desc_ready;
  wire engine_load = desc_take || (fill_take && !fill_empty);

  // Remember a fill that waited alone
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      fill_waiting_reg <= 1'b0;
    end else begin
      fill_waiting_reg <= s_fill_valid && !fill_take && (fill_waiting_reg || !s_desc_valid);
    end
  end

  // Hold the engine request
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      rd_valid_reg <= 1'b0;
    end else if (engine_load) begin
      rd_valid_reg <= 1'b1;
    end else if (m_rd_desc_ready) begin
      rd_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (desc_take) begin
      rd_data_reg[`ILL_RDD_ADDR]   <= s_desc_addr;
      rd_data_reg[`ILL_RDD_STRIDE] <= {`ILL_RDD_STRIDE_W{1'b0}};
      rd_data_reg[`ILL_RDD_BYTES]  <= DESC_BYTES;
      rd_data_reg[`ILL_RDD_LINES]  <= DESC_LINES;
    end else if (engine_load) begin
      rd_data_reg[`ILL_RDD_ADDR]   <= s_fill_data[`ILL_PWB_FD_ADDR];
      rd_data_reg[`ILL_RDD_STRIDE] <= s_fill_data[`ILL_PWB_FD_STRIDE];
      rd_data_reg[`ILL_RDD_BYTES]  <= fill_bytes;
      rd_data_reg[`ILL_RDD_LINES]  <= FILL_LINES;
    end
  end

  // Record each request for the returning data
  ill_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(desc_take || fill_take),
      .s_ready(info_ready),
      .s_data({fill_word, s_fill_data[`ILL_PWB_FD_HALF], fill_take && fill_empty, fill_take}),
      .m_valid(m_info_valid),
      .m_ready(m_info_ready),
      .m_data(info_data),
      .count(info_count)
  );

  // Outputs
  assign s_desc_ready = desc_ready;
  assign s_fill_ready = fill_ready;
  assign m_rd_desc_valid = rd_valid_reg && aresetn;
  assign m_rd_desc_data = rd_data_reg;
  assign m_info_fill = info_data[0];
  assign m_info_empty = info_data[1];
  assign m_info_half = info_data[2];
  assign m_info_word = info_data[INFO_W-1:3];

  // Only the queue's valid is used, and k_start only for its word index.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INFO_COUNT_W-1:0] unused_info_count = info_count;
  wire [`ILL_PWB_SAMPLES_W-1:0] unused_fill_kstart = fill_kstart;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
