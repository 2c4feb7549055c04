// Beamformer DMA abort proof harness

`include "ill_pwb_defs.vh"

module ill_pwb_dma_abort_formal (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_desc_valid,
    input logic [`ILL_ADDR_W-1:0] s_desc_addr,
    input logic s_fill_valid,
    input logic [`ILL_PWB_FD_W-1:0] s_fill_data,
    input logic s_seg_valid,
    input logic [`ILL_PWB_SD_W-1:0] s_seg_data,
    input logic [`ILL_PWB_LANES-1:0] s_pix_valid,
    input logic [`ILL_PWB_LANES*`ILL_PWB_OUT_W-1:0] s_pix_data,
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
    input logic m_axi_bvalid
);

  localparam int OUT_W = 6;
  localparam int MAX_ROWS = `ILL_PWB_MAX_ROWS;

  logic s_desc_ready;
  logic m_desc_beat_valid;
  logic [`ILL_AXI_DATA_W-1:0] m_desc_beat_data;
  logic m_desc_beat_last;
  logic s_fill_ready;
  logic m_chw_valid;
  logic m_chw_half;
  logic [`ILL_PWB_CHANNEL_W-1:0] m_chw_channel;
  logic [`ILL_PWB_WORD_IDX_W-1:0] m_chw_word;
  logic [`ILL_PWB_WORD_W-1:0] m_chw_data;
  logic fill_done;
  logic s_seg_ready;
  logic [`ILL_PWB_LANES-1:0] s_pix_ready;
  logic out_done;
  logic dma_error;
  logic [`ILL_PWB_ERR_W-1:0] dma_error_data;
  logic dma_quiet;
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

  ill_pwb_dma u_dma (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .s_desc_valid(s_desc_valid),
      .s_desc_ready(s_desc_ready),
      .s_desc_addr(s_desc_addr),
      .m_desc_beat_valid(m_desc_beat_valid),
      .m_desc_beat_data(m_desc_beat_data),
      .m_desc_beat_last(m_desc_beat_last),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_data(s_fill_data),
      .m_chw_valid(m_chw_valid),
      .m_chw_half(m_chw_half),
      .m_chw_channel(m_chw_channel),
      .m_chw_word(m_chw_word),
      .m_chw_data(m_chw_data),
      .fill_done(fill_done),
      .s_seg_valid(s_seg_valid),
      .s_seg_ready(s_seg_ready),
      .s_seg_data(s_seg_data),
      .s_pix_valid(s_pix_valid),
      .s_pix_ready(s_pix_ready),
      .s_pix_data(s_pix_data),
      .out_done(out_done),
      .dma_error(dma_error),
      .dma_error_data(dma_error_data),
      .dma_quiet(dma_quiet),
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
      .m_axi_bready(m_axi_bready)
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
  logic [OUT_W-1:0] writes_taken;
  logic [OUT_W-1:0] writes_sent;
  logic [OUT_W-1:0] writes_owed;
  logic ar_waiting;
  logic aw_waiting;
  logic w_waiting;
  logic r_waiting;
  logic b_waiting;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      reads_out <= '0;
      writes_taken <= '0;
      writes_sent <= '0;
      writes_owed <= '0;
    end else begin
      reads_out <= reads_out + OUT_W'(ar_take) - OUT_W'(r_take && m_axi_rlast);
      writes_taken <= writes_taken + OUT_W'(aw_take) - OUT_W'(b_take);
      writes_sent <= writes_sent + OUT_W'(w_take && m_axi_wlast) - OUT_W'(b_take);
      writes_owed <= writes_owed + OUT_W'(m_axi_awvalid && !aw_waiting) - OUT_W'(w_take && m_axi_wlast);
    end
  end

  always_ff @(posedge aclk) begin
    ar_waiting <= aresetn && !job_flush && m_axi_arvalid && !m_axi_arready;
    aw_waiting <= aresetn && !job_flush && m_axi_awvalid && !m_axi_awready;
    w_waiting  <= aresetn && !job_flush && m_axi_wvalid && !m_axi_wready;
    r_waiting  <= aresetn && m_axi_rvalid && !m_axi_rready;
    b_waiting  <= aresetn && m_axi_bvalid && !m_axi_bready;
  end

  // Keep what was presented in the previous cycle
  logic [`ILL_ADDR_W-1:0] araddr_past;
  logic [7:0] arlen_past;
  logic [`ILL_ADDR_W-1:0] awaddr_past;
  logic [7:0] awlen_past;
  logic [`ILL_AXI_STRB_W-1:0] wstrb_past;
  logic wlast_past;
  logic [1:0] rresp_past;
  logic rlast_past;
  logic [1:0] bresp_past;

  always_ff @(posedge aclk) begin
    araddr_past <= m_axi_araddr;
    arlen_past <= m_axi_arlen;
    awaddr_past <= m_axi_awaddr;
    awlen_past <= m_axi_awlen;
    wstrb_past <= m_axi_wstrb;
    wlast_past <= m_axi_wlast;
    rresp_past <= m_axi_rresp;
    rlast_past <= m_axi_rlast;
    bresp_past <= m_axi_bresp;
  end

  // The slave holds a response until it is taken and answers only bursts it owes, a write only
  // after its address and last beat. The sequencer flushes only a quiet unit, sends output
  // segments of 1 to 4,096 rows at even addresses, and asks only for a descriptor at a 16-byte
  // boundary.
  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!r_waiting || (m_axi_rvalid && (m_axi_rresp == rresp_past) && (m_axi_rlast == rlast_past)));
      assume (!b_waiting || (m_axi_bvalid && (m_axi_bresp == bresp_past)));
      assume (!m_axi_rvalid || (reads_out != '0));
      assume (!m_axi_bvalid || ((writes_taken != '0) && (writes_sent != '0)));
      assume (!job_flush || (dma_quiet && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && (reads_out == '0) && (writes_taken == '0) && (writes_sent == '0) && (writes_owed == '0)));
      assume (!s_seg_valid || ((s_seg_data[`ILL_PWB_SD_ROWS] != '0) && (int'(s_seg_data[`ILL_PWB_SD_ROWS]) <= MAX_ROWS)));
      assume (!s_seg_valid || (!s_seg_data[0] && !s_seg_data[`ILL_ADDR_W]));
      assume (!s_desc_valid || (s_desc_addr[`ILL_PWB_DESC_ALIGN_BITS-1:0] == '0));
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

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      ar_held : assert (!ar_waiting || (m_axi_arvalid && (m_axi_araddr == araddr_past) && (m_axi_arlen == arlen_past)));
      aw_held : assert (!aw_waiting || (m_axi_awvalid && (m_axi_awaddr == awaddr_past) && (m_axi_awlen == awlen_past)));
      w_held : assert (!w_waiting || (m_axi_wvalid && (m_axi_wstrb == wstrb_past) && (m_axi_wlast == wlast_past)));
      w_after_address : assert (!m_axi_wvalid || (writes_owed != '0));
      no_read_request_after_error : assert (!(error_seen && m_axi_arvalid) || ar_waiting);
      no_write_request_after_error : assert (!(error_seen && m_axi_awvalid) || aw_waiting);
      no_strobe_after_error : assert (!(error_seen && m_axi_wvalid && (m_axi_wstrb != '0)) || (w_kept && w_waiting));
      owed_beats_flow : assert (!(error_seen && (writes_owed != '0)) || m_axi_wvalid);
      responses_taken_after_error : assert (!error_seen || (m_axi_rready && m_axi_bready));
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      error_with_beat_waiting : cover (error_now && !error_seen && m_axi_wvalid && !m_axi_wready && (m_axi_wstrb != '0));
      zero_beat_after_error : cover (error_seen && w_take && (m_axi_wstrb == '0));
      read_error_with_reads_out : cover (error_now && m_axi_rvalid && (reads_out > OUT_W'(1)));
      write_error_with_beats_owed : cover (error_now && m_axi_bvalid && (writes_owed != '0));
      write_held_after_error : cover (error_seen && aw_waiting);
      read_held_after_error : cover (error_seen && ar_waiting);
      flush_after_error : cover (job_flush && error_seen);
    end
  end

endmodule
