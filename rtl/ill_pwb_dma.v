// Beamformer DMA

`include "ill_pwb_defs.vh"

module ill_pwb_dma (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire s_desc_valid,
    output wire s_desc_ready,
    input wire [`ILL_ADDR_W-1:0] s_desc_addr,
    output wire m_desc_beat_valid,
    output wire [`ILL_AXI_DATA_W-1:0] m_desc_beat_data,
    output wire m_desc_beat_last,
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`ILL_PWB_FD_W-1:0] s_fill_data,
    output wire m_chw_valid,
    output wire m_chw_half,
    output wire [`ILL_PWB_CHANNEL_W-1:0] m_chw_channel,
    output wire [`ILL_PWB_WORD_IDX_W-1:0] m_chw_word,
    output wire [`ILL_PWB_WORD_W-1:0] m_chw_data,
    output wire fill_done,
    input wire s_seg_valid,
    output wire s_seg_ready,
    input wire [`ILL_PWB_SD_W-1:0] s_seg_data,
    input wire [`ILL_PWB_LANES-1:0] s_pix_valid,
    output wire [`ILL_PWB_LANES-1:0] s_pix_ready,
    input wire [`ILL_PWB_LANES*`ILL_PWB_OUT_W-1:0] s_pix_data,
    output wire out_done,
    output wire dma_error,
    output wire [`ILL_PWB_ERR_W-1:0] dma_error_data,
    output wire dma_quiet,
    output wire [`ILL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ILL_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`ILL_AXI_ID_W-1:0] m_axi_rid,
    input wire [`ILL_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    output wire [`ILL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ILL_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`ILL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ILL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`ILL_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready
);

  // Widths
  localparam ADDR_W = `ILL_ADDR_W;
  localparam DATA_W = `ILL_AXI_DATA_W;
  localparam STRB_W = `ILL_AXI_STRB_W;
  localparam OFFSET_W = $clog2(STRB_W);
  localparam BURST_W = $clog2(`ILL_AXI_MAX_BEATS);
  localparam LANES = `ILL_PWB_LANES;
  localparam PIXEL_W = `ILL_PWB_OUT_W;
  localparam SLOT_W = $clog2(`ILL_PWB_DMA_BEAT_PIXELS);
  localparam RESP_W = 2;

  // Error state and report
  reg error_held_reg;
  reg report_reg;
  reg report_write_reg;
  reg [RESP_W-1:0] report_resp_reg;
  reg [ADDR_W-1:0] report_addr_reg;
  reg dma_error_reg;
  reg [`ILL_PWB_ERR_W-1:0] dma_error_data_reg;

  // Read request path
  wire rd_desc_valid;
  wire rd_desc_ready;
  wire [`ILL_RDD_W-1:0] rd_desc_data;
  wire info_valid;
  wire info_ready;
  wire info_fill;
  wire info_empty;
  wire info_half;
  wire [`ILL_PWB_WORD_IDX_W-1:0] info_word;

  // Read bursts and realigned beats
  wire burst_valid;
  wire burst_ready;
  wire [ADDR_W-1:0] burst_addr;
  wire [OFFSET_W-1:0] burst_head;
  wire [OFFSET_W-1:0] burst_end;
  wire burst_spill;
  wire burst_first;
  wire burst_last;
  wire sample_valid;
  wire sample_ready;
  wire [DATA_W-1:0] sample_data;
  wire sample_last;
  wire beat_pending;

  // Write path
  wire [LANES-1:0] seg_ready;
  wire aw_seg_ready;
  wire order_valid;
  wire order_ready;
  wire order_lane;
  wire [BURST_W-1:0] order_len;
  wire [LANES-1:0] beat_valid;
  wire [LANES-1:0] beat_ready;
  wire [LANES*DATA_W-1:0] beat_data;
  wire [LANES*STRB_W-1:0] beat_strb;
  wire [ADDR_W-1:0] b_addr;
  wire write_idle;

  // Stop issuing in the error's own cycle, so that no burst is presented
  // after the response that failed.
  wire read_error_now = m_axi_rvalid && m_axi_rready && (m_axi_rresp != `ILL_AXI_RESP_OKAY);
  wire write_error_now = m_axi_bvalid && m_axi_bready && (m_axi_bresp != `ILL_AXI_RESP_OKAY);
  wire error_now = read_error_now || write_error_now;
  wire error_stop = error_held_reg || error_now;
  wire error_first = error_now && !error_held_reg;

  // Take a pass when every lane and the burst cutter have room
  wire seg_open = aw_seg_ready && (&seg_ready) && !error_held_reg && aresetn;
  wire seg_take = s_seg_valid && seg_open;
  wire [ADDR_W-1:0] seg_addr0 = s_seg_data[`ILL_PWB_SD_ADDR0];
  wire [ADDR_W-1:0] seg_addr1 = s_seg_data[`ILL_PWB_SD_ADDR1];

  // Hold the first error
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      error_held_reg <= 1'b0;
      report_reg <= 1'b0;
      dma_error_reg <= 1'b0;
    end else begin
      if (error_now) begin
        error_held_reg <= 1'b1;
      end
      report_reg <= error_first;
      dma_error_reg <= report_reg;
    end
  end

  // Keep the read error when both directions fail in one cycle
  always @(posedge aclk) begin
    if (error_first) begin
      report_write_reg <= !read_error_now;
      report_resp_reg  <= read_error_now ? m_axi_rresp : m_axi_bresp;
      report_addr_reg  <= b_addr;
    end
  end

  // The failing read beat is the captured beat in the next cycle, so the
  // burst queue's head is then its burst.
  always @(posedge aclk) begin
    if (report_reg) begin
      dma_error_data_reg[`ILL_PWB_ERR_ADDR]  <= report_write_reg ? report_addr_reg : burst_addr;
      dma_error_data_reg[`ILL_PWB_ERR_RESP]  <= report_resp_reg;
      dma_error_data_reg[`ILL_PWB_ERR_WRITE] <= report_write_reg;
    end
  end

  // Descriptor and fill requests
  ill_pwb_dma_request u_request (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_held(error_held_reg),
      .s_desc_valid(s_desc_valid),
      .s_desc_ready(s_desc_ready),
      .s_desc_addr(s_desc_addr),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_data(s_fill_data),
      .m_rd_desc_valid(rd_desc_valid),
      .m_rd_desc_ready(rd_desc_ready),
      .m_rd_desc_data(rd_desc_data),
      .m_info_valid(info_valid),
      .m_info_ready(info_ready),
      .m_info_fill(info_fill),
      .m_info_empty(info_empty),
      .m_info_half(info_half),
      .m_info_word(info_word)
  );

  // Read engine
  ill_dma_rd u_rd (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .error_held(error_held_reg),
      .s_rd_desc_valid(rd_desc_valid),
      .s_rd_desc_ready(rd_desc_ready),
      .s_rd_desc_data(rd_desc_data),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_burst_valid(burst_valid),
      .m_burst_ready(burst_ready),
      .m_burst_addr(burst_addr),
      .m_burst_head(burst_head),
      .m_burst_end(burst_end),
      .m_burst_spill(burst_spill),
      .m_burst_first(burst_first),
      .m_burst_last(burst_last)
  );

  ill_dma_realign u_realign (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .error_held(error_held_reg),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_burst_valid(burst_valid),
      .s_burst_ready(burst_ready),
      .s_burst_head(burst_head),
      .s_burst_end(burst_end),
      .s_burst_spill(burst_spill),
      .s_burst_first(burst_first),
      .s_burst_last(burst_last),
      .m_sample_valid(sample_valid),
      .m_sample_ready(sample_ready),
      .m_sample_data(sample_data),
      .m_sample_last(sample_last),
      .beat_pending(beat_pending)
  );

  // Descriptor beats and channel buffer words
  ill_pwb_dma_route u_route (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_held(error_held_reg),
      .s_info_valid(info_valid),
      .s_info_ready(info_ready),
      .s_info_fill(info_fill),
      .s_info_empty(info_empty),
      .s_info_half(info_half),
      .s_info_word(info_word),
      .s_sample_valid(sample_valid),
      .s_sample_ready(sample_ready),
      .s_sample_data(sample_data),
      .s_sample_last(sample_last),
      .m_desc_beat_valid(m_desc_beat_valid),
      .m_desc_beat_data(m_desc_beat_data),
      .m_desc_beat_last(m_desc_beat_last),
      .m_chw_valid(m_chw_valid),
      .m_chw_half(m_chw_half),
      .m_chw_channel(m_chw_channel),
      .m_chw_word(m_chw_word),
      .m_chw_data(m_chw_data),
      .fill_done(fill_done)
  );

  // Pixel packers, one per lane
  ill_pwb_dma_pack u_pack0 (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_held(error_held_reg),
      .s_seg_valid(seg_take),
      .s_seg_ready(seg_ready[0]),
      .s_seg_slot(seg_addr0[OFFSET_W-1:OFFSET_W-SLOT_W]),
      .s_seg_rows(s_seg_data[`ILL_PWB_SD_ROWS]),
      .s_pix_valid(s_pix_valid[0]),
      .s_pix_ready(s_pix_ready[0]),
      .s_pix_data(s_pix_data[0+:PIXEL_W]),
      .m_beat_valid(beat_valid[0]),
      .m_beat_ready(beat_ready[0]),
      .m_beat_data(beat_data[0+:DATA_W]),
      .m_beat_strb(beat_strb[0+:STRB_W])
  );

  ill_pwb_dma_pack u_pack1 (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_held(error_held_reg),
      .s_seg_valid(seg_take && s_seg_data[`ILL_PWB_SD_LANE1]),
      .s_seg_ready(seg_ready[1]),
      .s_seg_slot(seg_addr1[OFFSET_W-1:OFFSET_W-SLOT_W]),
      .s_seg_rows(s_seg_data[`ILL_PWB_SD_ROWS]),
      .s_pix_valid(s_pix_valid[1]),
      .s_pix_ready(s_pix_ready[1]),
      .s_pix_data(s_pix_data[PIXEL_W+:PIXEL_W]),
      .m_beat_valid(beat_valid[1]),
      .m_beat_ready(beat_ready[1]),
      .m_beat_data(beat_data[DATA_W+:DATA_W]),
      .m_beat_strb(beat_strb[STRB_W+:STRB_W])
  );

  // Write bursts and responses
  ill_pwb_dma_aw u_aw (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .s_seg_valid(seg_take),
      .s_seg_ready(aw_seg_ready),
      .s_seg_data(s_seg_data),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_order_valid(order_valid),
      .m_order_ready(order_ready),
      .m_order_lane(order_lane),
      .m_order_len(order_len),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .b_addr(b_addr),
      .write_idle(write_idle),
      .out_done(out_done)
  );

  // Write data in burst order
  ill_pwb_dma_w u_w (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .s_order_valid(order_valid),
      .s_order_ready(order_ready),
      .s_order_lane(order_lane),
      .s_order_len(order_len),
      .s_beat_valid(beat_valid),
      .s_beat_ready(beat_ready),
      .s_beat_data(beat_data),
      .s_beat_strb(beat_strb),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready)
  );

  // Outputs
  assign s_seg_ready = seg_open;
  assign dma_error = dma_error_reg && aresetn;
  assign dma_error_data = dma_error_data_reg;
  assign dma_quiet = !burst_valid && !beat_pending && write_idle && !report_reg && !dma_error_reg;

  // The master uses one ID, so response IDs carry nothing, and the packers
  // take only the sample slot of each start address.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ILL_AXI_ID_W-1:0] unused_rid = m_axi_rid;
  wire [`ILL_AXI_ID_W-1:0] unused_bid = m_axi_bid;
  wire [ADDR_W-1:0] unused_seg_addr0 = seg_addr0;
  wire [ADDR_W-1:0] unused_seg_addr1 = seg_addr1;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
