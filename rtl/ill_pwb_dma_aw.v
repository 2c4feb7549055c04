// Beamformer DMA write bursts

`include "ill_pwb_defs.vh"

module ill_pwb_dma_aw (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_stop,
    input wire s_seg_valid,
    output wire s_seg_ready,
    input wire [`ILL_PWB_SD_W-1:0] s_seg_data,
    output wire [`ILL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ILL_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire m_order_valid,
    input wire m_order_ready,
    output wire m_order_lane,
    output wire [$clog2(`ILL_AXI_MAX_BEATS)-1:0] m_order_len,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`ILL_ADDR_W-1:0] b_addr,
    output wire write_idle,
    output wire out_done
);

  // Widths
  localparam ADDR_W = `ILL_ADDR_W;
  localparam OFFSET_W = $clog2(`ILL_AXI_STRB_W);
  localparam BEAT_ADDR_W = ADDR_W - OFFSET_W;
  localparam BURST_W = $clog2(`ILL_AXI_MAX_BEATS);
  localparam LEN_W = 8;
  localparam LANES = `ILL_PWB_LANES;
  localparam ROWS_W = `ILL_PWB_ROWS_W;
  localparam BYTES_W = ROWS_W + 1;
  localparam SPLIT_W = 8;
  localparam [SPLIT_W:0] SPLIT_BYTES = 1 << SPLIT_W;
  localparam SEG_DEPTH = 2;
  localparam SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam WRITE_DEPTH = `ILL_AXI_MAX_WRITES;
  localparam WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam RESPONSE_W = BEAT_ADDR_W + 1;
  localparam ORDER_W = BURST_W + 1;

  // Pass being cut into bursts
  reg [LANES-1:0] active_reg;
  reg [ADDR_W-1:0] addr_reg[0:LANES-1];
  reg [BYTES_W-1:0] left_reg[0:LANES-1];
  reg turn_reg;
  reg job_last_reg;

  // Request register
  reg awvalid_reg;
  reg [BEAT_ADDR_W-1:0] aw_beat_reg;
  reg [BURST_W-1:0] aw_len_m1_reg;

  reg out_done_reg;

  wire seg_valid;
  wire [`ILL_PWB_SD_W-1:0] seg_data;
  wire [SEG_COUNT_W-1:0] seg_count;
  wire response_ready;
  wire response_valid;
  wire [RESPONSE_W-1:0] response_data;
  wire [WRITE_COUNT_W-1:0] response_count;
  wire order_ready;
  wire [ORDER_W-1:0] order_data;
  wire [WRITE_COUNT_W-1:0] order_count;

  // Alternate the lanes, lane 0 first, until one runs out
  wire walk_valid = |active_reg;
  wire pick = active_reg[1] && (!active_reg[0] || turn_reg);
  wire other_active = pick ? active_reg[0] : active_reg[1];
  wire [ADDR_W-1:0] pick_addr = addr_reg[pick];
  wire [BYTES_W-1:0] pick_left = left_reg[pick];

  // Burst length up to the next split boundary
  wire [SPLIT_W:0] room = SPLIT_BYTES - {1'b0, pick_addr[SPLIT_W-1:0]};
  wire pick_last = (pick_left <= {{(BYTES_W - SPLIT_W - 1) {1'b0}}, room});
  wire [SPLIT_W-1:0] burst_bytes = pick_last ? pick_left[SPLIT_W-1:0] : room[SPLIT_W-1:0];
  wire [SPLIT_W-1:0] burst_span = {{(SPLIT_W - OFFSET_W) {1'b0}}, pick_addr[OFFSET_W-1:0]} + burst_bytes - 1'b1;
  wire [BURST_W-1:0] burst_len_m1 = burst_span[OFFSET_W+:BURST_W];
  wire pass_end = pick_last && !other_active;

  // Next burst of the lane starts on the boundary
  wire [ADDR_W-SPLIT_W-1:0] next_block = pick_addr[ADDR_W-1:SPLIT_W] + 1'b1;
  wire [BYTES_W-1:0] next_left = pick_left - {{(BYTES_W - SPLIT_W - 1) {1'b0}}, room};

  // Issue while the response and order queues have room
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire issue = walk_valid && aw_free && response_ready && order_ready && !error_stop;
  wire walk_load = seg_valid && (!walk_valid || (issue && pass_end));
  wire b_take = m_axi_bvalid && aresetn;

  // Segment fields
  wire [BYTES_W-1:0] seg_bytes = {seg_data[`ILL_PWB_SD_ROWS], 1'b0};

  // Track the lanes of the pass
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      active_reg <= {LANES{1'b0}};
      turn_reg   <= 1'b0;
    end else if (walk_load) begin
      active_reg <= {seg_data[`ILL_PWB_SD_LANE1], 1'b1};
      turn_reg   <= 1'b0;
    end else if (issue) begin
      if (pick_last) begin
        active_reg[pick] <= 1'b0;
      end
      turn_reg <= !pick;
    end
  end

  always @(posedge aclk) begin
    if (walk_load) begin
      addr_reg[0]  <= seg_data[`ILL_PWB_SD_ADDR0];
      addr_reg[1]  <= seg_data[`ILL_PWB_SD_ADDR1];
      left_reg[0]  <= seg_bytes;
      left_reg[1]  <= seg_bytes;
      job_last_reg <= seg_data[`ILL_PWB_SD_JOB_LAST];
    end else if (issue && !pick_last) begin
      addr_reg[pick] <= {next_block, {SPLIT_W{1'b0}}};
      left_reg[pick] <= next_left;
    end
  end

  // Present the request
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      awvalid_reg <= 1'b0;
    end else if (issue) begin
      awvalid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (issue) begin
      aw_beat_reg   <= pick_addr[ADDR_W-1:OFFSET_W];
      aw_len_m1_reg <= burst_len_m1;
    end
  end

  // Signal the last response of the job
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      out_done_reg <= 1'b0;
    end else begin
      out_done_reg <= b_take && response_data[0] && !error_stop;
    end
  end

  // Passes waiting to be cut
  ill_fifo #(
      .WIDTH(`ILL_PWB_SD_W),
      .DEPTH(SEG_DEPTH)
  ) u_seg_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(s_seg_valid),
      .s_ready(s_seg_ready),
      .s_data(s_seg_data),
      .m_valid(seg_valid),
      .m_ready(walk_load),
      .m_data(seg_data),
      .count(seg_count)
  );

  // Bursts waiting for their response
  ill_fifo #(
      .WIDTH(RESPONSE_W),
      .DEPTH(WRITE_DEPTH)
  ) u_response_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(issue),
      .s_ready(response_ready),
      .s_data({pick_addr[ADDR_W-1:OFFSET_W], job_last_reg && pass_end}),
      .m_valid(response_valid),
      .m_ready(b_take),
      .m_data(response_data),
      .count(response_count)
  );

  // Bursts waiting for their data
  ill_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(WRITE_DEPTH)
  ) u_order_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(issue),
      .s_ready(order_ready),
      .s_data({pick, burst_len_m1}),
      .m_valid(m_order_valid),
      .m_ready(m_order_ready),
      .m_data(order_data),
      .count(order_count)
  );

  // Outputs
  assign m_axi_awid = {`ILL_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = {aw_beat_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen = {{(LEN_W - BURST_W) {1'b0}}, aw_len_m1_reg};
  assign m_axi_awsize = `ILL_AXI_SIZE_16B;
  assign m_axi_awburst = `ILL_AXI_BURST_INCR;
  assign m_axi_awcache = `ILL_AXI_CACHE_NORMAL;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = awvalid_reg && aresetn;
  assign m_axi_bready = aresetn;
  assign m_order_lane = order_data[ORDER_W-1];
  assign m_order_len = order_data[BURST_W-1:0];
  assign b_addr = {response_data[RESPONSE_W-1:1], {OFFSET_W{1'b0}}};
  assign write_idle = !response_valid;
  assign out_done = out_done_reg && aresetn;

  // The queues' valids and readies carry all the flow control, and the low
  // bits of the span are the last byte's place in its beat, which the
  // strobes already carry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPLIT_W-1:0] unused_burst_span = burst_span;
  wire [SEG_COUNT_W-1:0] unused_seg_count = seg_count;
  wire [WRITE_COUNT_W-1:0] unused_response_count = response_count;
  wire [WRITE_COUNT_W-1:0] unused_order_count = order_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
