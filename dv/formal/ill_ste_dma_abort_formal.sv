// DMA abort proof harness

`include "ill_ste_defs.vh"

module ill_ste_dma_abort_formal (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic m_axi_arready,
    input logic [`ILL_AXI_ID_W-1:0] m_axi_rid,
    input logic [`ILL_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [`ILL_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic s_rd_desc_valid,
    input logic [`ILL_RDD_W-1:0] s_rd_desc_data,
    input logic m_sample_ready,
    input logic s_wr_desc_valid,
    input logic [`ILL_WRD_W-1:0] s_wr_desc_data,
    input logic s_record_valid,
    input logic [`ILL_REC_W-1:0] s_record_data
);

  localparam int OUT_W = 6;
  localparam int LINE_BYTES_MAX = 2 << (`ILL_SAMPLES_W - 1);

  // One bit of each record lane stands for the whole beat, because every data bit of the W
  // register is loaded under one enable
  localparam int LOWER_PROBE = 0;
  localparam int UPPER_PROBE = `ILL_REC_W;

  logic [`ILL_AXI_ID_W-1:0] m_axi_arid;
  logic [`ILL_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [`ILL_AXI_ID_W-1:0] m_axi_awid;
  logic [`ILL_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [`ILL_AXI_DATA_W-1:0] m_axi_wdata;
  logic [`ILL_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic s_rd_desc_ready;
  logic m_sample_valid;
  logic [`ILL_AXI_DATA_W-1:0] m_sample_data;
  logic m_sample_last;
  logic s_wr_desc_ready;
  logic s_record_ready;
  logic wr_done;
  logic dma_error;
  logic [`ILL_ERR_W-1:0] dma_error_data;
  logic dma_quiet;

  ill_ste_dma u_dma (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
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
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .s_rd_desc_valid(s_rd_desc_valid),
      .s_rd_desc_ready(s_rd_desc_ready),
      .s_rd_desc_data(s_rd_desc_data),
      .m_sample_valid(m_sample_valid),
      .m_sample_ready(m_sample_ready),
      .m_sample_data(m_sample_data),
      .m_sample_last(m_sample_last),
      .s_wr_desc_valid(s_wr_desc_valid),
      .s_wr_desc_ready(s_wr_desc_ready),
      .s_wr_desc_data(s_wr_desc_data),
      .s_record_valid(s_record_valid),
      .s_record_ready(s_record_ready),
      .s_record_data(s_record_data),
      .wr_done(wr_done),
      .dma_error(dma_error),
      .dma_error_data(dma_error_data),
      .dma_quiet(dma_quiet)
  );

  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic error_now;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign error_now = (r_take && (m_axi_rresp != `ILL_AXI_RESP_OKAY)) || (b_take && (m_axi_bresp != `ILL_AXI_RESP_OKAY));

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  // Count bursts in flight on each channel
  logic [OUT_W-1:0] reads_out;
  logic [OUT_W-1:0] writes_sent;
  logic [OUT_W-1:0] writes_owed;
  logic ar_waiting;
  logic aw_waiting;
  logic w_waiting;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      reads_out <= '0;
      writes_sent <= '0;
      writes_owed <= '0;
    end else begin
      reads_out <= reads_out + OUT_W'(ar_take) - OUT_W'(r_take && m_axi_rlast);
      writes_sent <= writes_sent + OUT_W'(w_take && m_axi_wlast) - OUT_W'(b_take);
      writes_owed <= writes_owed + OUT_W'(m_axi_awvalid && !aw_waiting) - OUT_W'(w_take && m_axi_wlast);
    end
  end

  always_ff @(posedge aclk) begin
    ar_waiting <= aresetn && m_axi_arvalid && !m_axi_arready;
    aw_waiting <= aresetn && m_axi_awvalid && !m_axi_awready;
    w_waiting  <= aresetn && m_axi_wvalid && !m_axi_wready;
  end

  // The slave answers only bursts it owes, with a write response only after the last beat. The
  // sequencer flushes only a quiet unit, and read lines are at most one frame line long.
  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!m_axi_rvalid || (reads_out != '0));
      assume (!m_axi_bvalid || (writes_sent != '0));
      assume (!job_flush || (dma_quiet && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && (reads_out == '0) && (writes_sent == '0) && (writes_owed == '0)));
      assume (!s_rd_desc_valid || (int'(s_rd_desc_data[`ILL_RDD_BYTES]) <= LINE_BYTES_MAX));
    end
  end

  // Note the first error and the beat it found waiting
  logic error_seen;
  logic w_kept;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      error_seen <= 1'b0;
      w_kept <= 1'b0;
    end else begin
      if (error_now) begin
        error_seen <= 1'b1;
      end
      if (error_now && !error_seen) begin
        w_kept <= m_axi_wvalid && !m_axi_wready;
      end else if (w_take) begin
        w_kept <= 1'b0;
      end
    end
  end

  // Keep what was presented in the previous cycle
  logic [`ILL_ADDR_W-1:0] araddr_past;
  logic [7:0] arlen_past;
  logic [`ILL_ADDR_W-1:0] awaddr_past;
  logic [7:0] awlen_past;
  logic [`ILL_AXI_STRB_W-1:0] wstrb_past;
  logic wlast_past;
  logic [1:0] wdata_past;

  always_ff @(posedge aclk) begin
    araddr_past <= m_axi_araddr;
    arlen_past <= m_axi_arlen;
    awaddr_past <= m_axi_awaddr;
    awlen_past <= m_axi_awlen;
    wstrb_past <= m_axi_wstrb;
    wlast_past <= m_axi_wlast;
    wdata_past <= {m_axi_wdata[UPPER_PROBE], m_axi_wdata[LOWER_PROBE]};
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      ar_held : assert (!ar_waiting || (m_axi_arvalid && (m_axi_araddr == araddr_past) && (m_axi_arlen == arlen_past)));
      aw_held : assert (!aw_waiting || (m_axi_awvalid && (m_axi_awaddr == awaddr_past) && (m_axi_awlen == awlen_past)));
      w_held : assert (!w_waiting || (m_axi_wvalid && (m_axi_wstrb == wstrb_past) && (m_axi_wlast == wlast_past) && ({m_axi_wdata[UPPER_PROBE], m_axi_wdata[LOWER_PROBE]} == wdata_past)));
      no_read_request_after_error : assert (!(error_seen && m_axi_arvalid) || ar_waiting);
      no_write_request_after_error : assert (!(error_seen && m_axi_awvalid) || aw_waiting);
      no_strobe_after_error : assert (!(error_seen && m_axi_wvalid && (m_axi_wstrb != '0)) || (w_kept && w_waiting));
      owed_beats_flow : assert (!(error_seen && (writes_owed != '0)) || m_axi_wvalid);
      responses_taken_after_error : assert (!error_seen || (m_axi_rready && m_axi_bready));
      w_after_address : assert (!m_axi_wvalid || (writes_owed != '0));
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      error_with_beat_waiting : cover (error_now && !error_seen && m_axi_wvalid && !m_axi_wready && (m_axi_wstrb != '0));
      zero_beat_after_error : cover (error_seen && w_take && (m_axi_wstrb == '0));
      read_error_with_reads_out : cover (error_now && m_axi_rvalid && (reads_out > OUT_W'(1)));
      write_held_after_error : cover (error_seen && aw_waiting);
    end
  end

endmodule
