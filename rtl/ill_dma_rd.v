// DMA read requests

`include "ill_axi_defs.vh"

module ill_dma_rd (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_stop,
    input wire error_held,
    input wire s_rd_desc_valid,
    output wire s_rd_desc_ready,
    input wire [`ILL_RDD_W-1:0] s_rd_desc_data,
    output wire [`ILL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ILL_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire m_burst_valid,
    input wire m_burst_ready,
    output wire [`ILL_ADDR_W-1:0] m_burst_addr,
    output wire [$clog2(`ILL_AXI_STRB_W)-1:0] m_burst_head,
    output wire [$clog2(`ILL_AXI_STRB_W)-1:0] m_burst_end,
    output wire m_burst_spill,
    output wire m_burst_first,
    output wire m_burst_last
);

  // Widths
  localparam OFFSET_W = $clog2(`ILL_AXI_STRB_W);
  localparam BEAT_ADDR_W = `ILL_ADDR_W - OFFSET_W;
  localparam PAGE_BEAT_W = `ILL_AXI_BOUNDARY_BITS - OFFSET_W;
  localparam BURST_W = $clog2(`ILL_AXI_MAX_BEATS);
  localparam BYTES_W = `ILL_RDD_BYTES_W;
  localparam LINE_BEATS_W = BYTES_W - OFFSET_W;
  localparam LEN_W = 8;
  localparam QUEUE_DEPTH = `ILL_AXI_MAX_READS;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam QUEUE_W = BEAT_ADDR_W + 2 * OFFSET_W + 3;

  // Descriptor walker
  reg desc_active_reg;
  reg [`ILL_ADDR_W-1:0] line_addr_reg;
  reg [`ILL_RDD_STRIDE_W-1:0] stride_reg;
  reg [BYTES_W-1:0] bytes_m1_reg;
  reg [`ILL_RDD_LINES_W-1:0] lines_left_reg;

  // Line slot
  reg line_valid_reg;
  reg [BEAT_ADDR_W-1:0] line_beat_reg;
  reg [LINE_BEATS_W-1:0] line_beats_m1_reg;
  reg [OFFSET_W-1:0] line_head_reg;
  reg [OFFSET_W-1:0] line_end_reg;
  reg line_spill_reg;

  // Line being split into bursts
  reg split_valid_reg;
  reg [BEAT_ADDR_W-1:0] split_beat_reg;
  reg [LINE_BEATS_W-1:0] split_left_m1_reg;
  reg split_first_reg;
  reg [OFFSET_W-1:0] split_head_reg;
  reg [OFFSET_W-1:0] split_end_reg;
  reg split_spill_reg;

  // Request register
  reg arvalid_reg;
  reg [BEAT_ADDR_W-1:0] ar_beat_reg;
  reg [BURST_W-1:0] ar_len_m1_reg;

  wire queue_ready;
  wire queue_valid;
  wire [QUEUE_W-1:0] queue_data;
  wire [QUEUE_COUNT_W-1:0] queue_count;

  // Descriptor fields
  wire [BYTES_W-1:0] desc_bytes = s_rd_desc_data[`ILL_RDD_BYTES];
  wire [`ILL_RDD_LINES_W-1:0] desc_lines = s_rd_desc_data[`ILL_RDD_LINES];
  wire desc_empty = (desc_bytes == {BYTES_W{1'b0}}) || (desc_lines == {`ILL_RDD_LINES_W{1'b0}});
  wire desc_ready = error_held || !desc_active_reg;
  wire desc_take = s_rd_desc_valid && desc_ready && aresetn;
  wire desc_load = desc_take && !error_held && !desc_empty;

  // Burst length, limited by the line end and the 4 KB page
  wire page_tail = &split_beat_reg[PAGE_BEAT_W-1:BURST_W];
  wire [BURST_W-1:0] boundary_m1 = page_tail ? ~split_beat_reg[BURST_W-1:0] : {BURST_W{1'b1}};
  wire split_last = (split_left_m1_reg <= {{(LINE_BEATS_W - BURST_W) {1'b0}}, boundary_m1});
  wire [BURST_W-1:0] burst_len_m1 = split_last ? split_left_m1_reg[BURST_W-1:0] : boundary_m1;
  wire [BURST_W:0] burst_len = {1'b0, burst_len_m1} + 1'b1;

  // Handshakes within the engine
  wire ar_free = !arvalid_reg || m_axi_arready;
  wire issue = split_valid_reg && ar_free && queue_ready && !error_stop;
  wire line_load = line_valid_reg && (!split_valid_reg || (issue && split_last));
  wire line_free = !line_valid_reg || line_load;
  wire line_make = desc_active_reg && line_free;

  // Line geometry from the running line address
  wire [OFFSET_W-1:0] line_head = line_addr_reg[OFFSET_W-1:0];
  wire [OFFSET_W:0] line_tail_sum = {1'b0, line_head} + {1'b0, bytes_m1_reg[OFFSET_W-1:0]};
  wire [LINE_BEATS_W-1:0] line_beats_m1 = bytes_m1_reg[BYTES_W-1:OFFSET_W] + {{(LINE_BEATS_W - 1) {1'b0}}, line_tail_sum[OFFSET_W]};

  // Next burst address, carrying into the page number only past 4 KB
  wire [PAGE_BEAT_W:0] split_low_next = {1'b0, split_beat_reg[PAGE_BEAT_W-1:0]} + {{(PAGE_BEAT_W - BURST_W) {1'b0}}, burst_len};
  wire [BEAT_ADDR_W-PAGE_BEAT_W-1:0] split_page = split_beat_reg[BEAT_ADDR_W-1:PAGE_BEAT_W];
  wire [BEAT_ADDR_W-PAGE_BEAT_W-1:0] split_page_next = split_page + {{(BEAT_ADDR_W - PAGE_BEAT_W - 1) {1'b0}}, split_low_next[PAGE_BEAT_W]};

  // Walk the descriptor one line at a time
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      desc_active_reg <= 1'b0;
      lines_left_reg  <= {`ILL_RDD_LINES_W{1'b0}};
    end else if (desc_load) begin
      desc_active_reg <= 1'b1;
      lines_left_reg  <= desc_lines;
    end else if (line_make) begin
      lines_left_reg <= lines_left_reg - 1'b1;
      if (lines_left_reg == {{(`ILL_RDD_LINES_W - 1) {1'b0}}, 1'b1}) begin
        desc_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (desc_load) begin
      line_addr_reg <= s_rd_desc_data[`ILL_RDD_ADDR];
      stride_reg <= s_rd_desc_data[`ILL_RDD_STRIDE];
      bytes_m1_reg <= desc_bytes - 1'b1;
    end else if (line_make) begin
      line_addr_reg <= line_addr_reg + {{(`ILL_ADDR_W - `ILL_RDD_STRIDE_W) {1'b0}}, stride_reg};
    end
  end

  // Hold one line ahead of the splitter
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      line_valid_reg <= 1'b0;
    end else if (line_make) begin
      line_valid_reg <= 1'b1;
    end else if (line_load) begin
      line_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (line_make) begin
      line_beat_reg <= line_addr_reg[`ILL_ADDR_W-1:OFFSET_W];
      line_beats_m1_reg <= line_beats_m1;
      line_head_reg <= line_head;
      line_end_reg <= bytes_m1_reg[OFFSET_W-1:0];
      line_spill_reg <= line_tail_sum[OFFSET_W];
    end
  end

  // Split the line into bursts
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      split_valid_reg <= 1'b0;
    end else if (line_load) begin
      split_valid_reg <= 1'b1;
    end else if (issue && split_last) begin
      split_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (line_load) begin
      split_beat_reg <= line_beat_reg;
      split_left_m1_reg <= line_beats_m1_reg;
      split_first_reg <= 1'b1;
      split_head_reg <= line_head_reg;
      split_end_reg <= line_end_reg;
      split_spill_reg <= line_spill_reg;
    end else if (issue) begin
      split_beat_reg <= {split_page_next, split_low_next[PAGE_BEAT_W-1:0]};
      split_left_m1_reg <= split_left_m1_reg - {{(LINE_BEATS_W - BURST_W - 1) {1'b0}}, burst_len};
      split_first_reg <= 1'b0;
    end
  end

  // Present the request
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      arvalid_reg <= 1'b0;
    end else if (issue) begin
      arvalid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (issue) begin
      ar_beat_reg   <= split_beat_reg;
      ar_len_m1_reg <= burst_len_m1;
    end
  end

  // Queue the burst for its returning data
  ill_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_burst_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(issue),
      .s_ready(queue_ready),
      .s_data({
        split_beat_reg, split_head_reg, split_end_reg, split_spill_reg, split_first_reg, split_last
      }),
      .m_valid(queue_valid),
      .m_ready(m_burst_ready),
      .m_data(queue_data),
      .count(queue_count)
  );

  // Outputs
  assign s_rd_desc_ready = desc_ready && aresetn;
  assign m_axi_arid = {`ILL_AXI_ID_W{1'b0}};
  assign m_axi_araddr = {ar_beat_reg, {OFFSET_W{1'b0}}};
  assign m_axi_arlen = {{(LEN_W - BURST_W) {1'b0}}, ar_len_m1_reg};
  assign m_axi_arsize = `ILL_AXI_SIZE_16B;
  assign m_axi_arburst = `ILL_AXI_BURST_INCR;
  assign m_axi_arcache = `ILL_AXI_CACHE_NORMAL;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = arvalid_reg && aresetn;

  assign m_burst_valid = queue_valid;
  assign m_burst_addr = {queue_data[QUEUE_W-1-:BEAT_ADDR_W], {OFFSET_W{1'b0}}};
  assign m_burst_head = queue_data[2*OFFSET_W+2:OFFSET_W+3];
  assign m_burst_end = queue_data[OFFSET_W+2:3];
  assign m_burst_spill = queue_data[2];
  assign m_burst_first = queue_data[1];
  assign m_burst_last = queue_data[0];

  // Only the queue valid is used, so the count is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_COUNT_W-1:0] unused_queue_count = queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
