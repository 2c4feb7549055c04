// Fetch and write-back DMA

`include "ill_ste_defs.vh"

module ill_ste_dma (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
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
    output wire m_axi_bready,
    input wire s_rd_desc_valid,
    output wire s_rd_desc_ready,
    input wire [`ILL_RDD_W-1:0] s_rd_desc_data,
    output wire m_sample_valid,
    input wire m_sample_ready,
    output wire [`ILL_AXI_DATA_W-1:0] m_sample_data,
    output wire m_sample_last,
    input wire s_wr_desc_valid,
    output wire s_wr_desc_ready,
    input wire [`ILL_WRD_W-1:0] s_wr_desc_data,
    input wire s_record_valid,
    output wire s_record_ready,
    input wire [`ILL_REC_W-1:0] s_record_data,
    output wire wr_done,
    output wire dma_error,
    output wire [`ILL_ERR_W-1:0] dma_error_data,
    output wire dma_quiet
);

  localparam OFFSET_W = $clog2(`ILL_AXI_STRB_W);

  // Error state
  reg error_held_reg;
  reg report_stage_reg;
  reg dma_error_reg;
  reg error_write_reg;
  reg [1:0] error_resp_reg;
  reg [`ILL_ADDR_W-1:0] error_addr_reg;

  // Read burst stream between the request and realigner halves
  wire burst_valid;
  wire burst_ready;
  wire [`ILL_ADDR_W-1:0] burst_addr;
  wire [OFFSET_W-1:0] burst_head;
  wire [OFFSET_W-1:0] burst_end;
  wire burst_spill;
  wire burst_first;
  wire burst_last;
  wire beat_pending;

  wire [`ILL_ADDR_W-1:0] response_addr;
  wire write_quiet;

  // Detect an error response at the pins so nothing new goes out after it
  wire read_error = m_axi_rvalid && m_axi_rready && (m_axi_rresp != `ILL_AXI_RESP_OKAY);
  wire write_error = m_axi_bvalid && m_axi_bready && (m_axi_bresp != `ILL_AXI_RESP_OKAY);
  wire error_now = read_error || write_error;
  wire error_stop = error_held_reg || error_now;
  wire error_first = error_now && !error_held_reg;

  ill_dma_rd u_rd (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .error_held(error_held_reg),
      .s_rd_desc_valid(s_rd_desc_valid),
      .s_rd_desc_ready(s_rd_desc_ready),
      .s_rd_desc_data(s_rd_desc_data),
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
      .m_sample_valid(m_sample_valid),
      .m_sample_ready(m_sample_ready),
      .m_sample_data(m_sample_data),
      .m_sample_last(m_sample_last),
      .beat_pending(beat_pending)
  );

  ill_ste_dma_wr u_wr (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .error_held(error_held_reg),
      .s_wr_desc_valid(s_wr_desc_valid),
      .s_wr_desc_ready(s_wr_desc_ready),
      .s_wr_desc_data(s_wr_desc_data),
      .s_record_valid(s_record_valid),
      .s_record_ready(s_record_ready),
      .s_record_data(s_record_data),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .wr_done(wr_done),
      .response_addr(response_addr),
      .write_quiet(write_quiet)
  );

  // Hold the first error until the flush
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      error_held_reg <= 1'b0;
      report_stage_reg <= 1'b0;
      dma_error_reg <= 1'b0;
    end else begin
      if (error_now) begin
        error_held_reg <= 1'b1;
      end
      report_stage_reg <= error_first;
      dma_error_reg <= report_stage_reg;
    end
  end

  // A read error's burst reaches the head of the burst queue one cycle after
  // the beat, when the realigner holds it, so its address is taken then.
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      error_write_reg <= 1'b0;
      error_resp_reg  <= `ILL_AXI_RESP_OKAY;
      error_addr_reg  <= {`ILL_ADDR_W{1'b0}};
    end else if (error_first) begin
      error_write_reg <= !read_error;
      error_resp_reg  <= read_error ? m_axi_rresp : m_axi_bresp;
      error_addr_reg  <= response_addr;
    end else if (report_stage_reg && !error_write_reg) begin
      error_addr_reg <= burst_addr;
    end
  end

  // Outputs
  assign dma_error = dma_error_reg && aresetn;
  assign dma_error_data[`ILL_ERR_ADDR] = error_addr_reg;
  assign dma_error_data[`ILL_ERR_RESP] = error_resp_reg;
  assign dma_error_data[`ILL_ERR_WRITE] = error_write_reg;
  assign dma_quiet = !burst_valid && !beat_pending && write_quiet && !report_stage_reg;

  // Every transfer uses ID 0, so the returned IDs carry nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*`ILL_AXI_ID_W-1:0] unused_id = {m_axi_rid, m_axi_bid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
