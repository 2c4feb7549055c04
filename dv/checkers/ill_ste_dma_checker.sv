// DMA checker

`include "ill_ste_defs.vh"

module ill_ste_dma_checker (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic [`ILL_AXI_ID_W-1:0] m_axi_arid,
    input logic [`ILL_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [`ILL_AXI_ID_W-1:0] m_axi_awid,
    input logic [`ILL_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`ILL_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`ILL_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic s_rd_desc_ready,
    input logic m_sample_valid,
    input logic m_sample_ready,
    input logic [`ILL_AXI_DATA_W-1:0] m_sample_data,
    input logic m_sample_last,
    input logic s_wr_desc_ready,
    input logic s_record_valid,
    input logic s_record_ready,
    input logic [`ILL_REC_W-1:0] s_record_data,
    input logic wr_done,
    input logic dma_error,
    input logic [`ILL_ERR_W-1:0] dma_error_data,
    input logic dma_quiet,
    input logic burst_valid,
    input logic burst_ready,
    input logic beat_pending,
    input logic [3:0] sample_count,
    input logic [5:0] beat_count
);

  localparam int MAX_LEN = `ILL_AXI_MAX_BEATS - 1;
  localparam int PAGE_BEATS = (1 << `ILL_AXI_BOUNDARY_BITS) / `ILL_AXI_STRB_W;
  localparam int OWED_DEPTH = 32;
  localparam int SAMPLE_DEPTH = 8;
  localparam int BEAT_DEPTH = 2 * `ILL_AXI_MAX_BEATS;
  localparam logic [`ILL_AXI_STRB_W-1:0] STRB_ALL = '1;
  localparam logic [`ILL_AXI_STRB_W-1:0] STRB_UPPER = 16'hFF00;
  localparam logic [`ILL_AXI_STRB_W-1:0] STRB_LOWER = 16'h00FF;

  // Handshakes
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic error_now;
  logic aw_new;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign error_now = (r_take && (m_axi_rresp != `ILL_AXI_RESP_OKAY)) || (b_take && (m_axi_bresp != `ILL_AXI_RESP_OKAY));

  // Track requests left waiting, outstanding bursts and the error
  logic ar_waiting;
  logic aw_waiting;
  logic w_waiting;
  logic error_seen;
  logic error_reported;
  logic w_before_error;
  int   reads_out;
  int   writes_out;

  assign aw_new = m_axi_awvalid && !aw_waiting;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
      reads_out  <= 0;
      writes_out <= 0;
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      w_waiting  <= m_axi_wvalid && !m_axi_wready;
      reads_out  <= reads_out + int'(ar_take) - int'(r_take && m_axi_rlast);
      writes_out <= writes_out + int'(aw_take) - int'(b_take);
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      error_seen <= 1'b0;
      error_reported <= 1'b0;
      w_before_error <= 1'b0;
    end else begin
      if (error_now) begin
        error_seen <= 1'b1;
      end
      if (dma_error) begin
        error_reported <= 1'b1;
      end
      if (error_now && !error_seen) begin
        w_before_error <= m_axi_wvalid && !m_axi_wready;
      end else if (w_take) begin
        w_before_error <= 1'b0;
      end
    end
  end

  // Keep the address of every outstanding burst for the error report
  logic [`ILL_ADDR_W-1:0] read_addr[OWED_DEPTH];
  logic [`ILL_ADDR_W-1:0] write_addr[OWED_DEPTH];
  int read_head;
  int read_tail;
  int write_head;
  int write_tail;
  logic read_error_now;
  logic [`ILL_ERR_W-1:0] error_expected;

  assign read_error_now = r_take && (m_axi_rresp != `ILL_AXI_RESP_OKAY);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      read_head  <= 0;
      read_tail  <= 0;
      write_head <= 0;
      write_tail <= 0;
    end else begin
      if (ar_take) begin
        read_addr[read_tail] <= m_axi_araddr;
        read_tail <= (read_tail + 1) % OWED_DEPTH;
      end
      if (r_take && m_axi_rlast) begin
        read_head <= (read_head + 1) % OWED_DEPTH;
      end
      if (aw_take) begin
        write_addr[write_tail] <= m_axi_awaddr;
        write_tail <= (write_tail + 1) % OWED_DEPTH;
      end
      if (b_take) begin
        write_head <= (write_head + 1) % OWED_DEPTH;
      end
    end
  end

  // Predict the report of the first error, a read taking precedence
  always_ff @(posedge aclk) begin
    if (error_now && !error_seen) begin
      if (read_error_now) begin
        error_expected[`ILL_ERR_WRITE] <= 1'b0;
        error_expected[`ILL_ERR_RESP]  <= m_axi_rresp;
        error_expected[`ILL_ERR_ADDR]  <= read_addr[read_head];
      end else begin
        error_expected[`ILL_ERR_WRITE] <= 1'b1;
        error_expected[`ILL_ERR_RESP]  <= m_axi_bresp;
        error_expected[`ILL_ERR_ADDR]  <= write_addr[write_head];
      end
    end
  end

  // Model the beats owed for every presented write address
  logic [7:0] owed_len[OWED_DEPTH];
  int owed_head;
  int owed_tail;
  int owed_bursts;
  int w_beat;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      owed_head <= 0;
      owed_tail <= 0;
      owed_bursts <= 0;
      w_beat <= 0;
    end else begin
      if (aw_new) begin
        owed_len[owed_tail] <= m_axi_awlen;
        owed_tail <= (owed_tail + 1) % OWED_DEPTH;
      end
      if (w_take) begin
        w_beat <= m_axi_wlast ? 0 : w_beat + 1;
        if (m_axi_wlast) begin
          owed_head <= (owed_head + 1) % OWED_DEPTH;
        end
      end
      owed_bursts <= owed_bursts + int'(aw_new) - int'(w_take && m_axi_wlast);
    end
  end

  // Queue the records stored for writing and take them off as their lanes go out
  localparam int RECORD_DEPTH = 128;

  logic [`ILL_REC_W-1:0] record_queue[RECORD_DEPTH];
  int record_head;
  int record_tail;
  int records_held;
  logic record_store;
  logic lower_lane;
  logic upper_lane;
  logic [`ILL_REC_W-1:0] lower_expected;
  logic [`ILL_REC_W-1:0] upper_expected;

  assign record_store = s_record_valid && s_record_ready && !error_seen;
  assign lower_lane = m_axi_wstrb[0];
  assign upper_lane = m_axi_wstrb[`ILL_AXI_STRB_W-1];
  assign lower_expected = record_queue[record_head];
  assign upper_expected = record_queue[(record_head+int'(lower_lane))%RECORD_DEPTH];

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      record_head  <= 0;
      record_tail  <= 0;
      records_held <= 0;
    end else begin
      if (record_store) begin
        record_queue[record_tail] <= s_record_data;
        record_tail <= (record_tail + 1) % RECORD_DEPTH;
      end
      if (w_take) begin
        record_head <= (record_head + int'(lower_lane) + int'(upper_lane)) % RECORD_DEPTH;
      end
      records_held <= records_held + int'(record_store) - (w_take ? int'(lower_lane) + int'(upper_lane) : 0);
    end
  end

  // Reset, with the valids in their handshake checkers
  outputs_low_in_reset :
  assert property (@(posedge aclk) !aresetn |-> !(m_axi_rready || m_axi_bready || s_rd_desc_ready || s_wr_desc_ready || s_record_ready))
  else $error("%m: ready high in reset");

  // Read address channel
  ill_handshake_checker #(
      .DATA_W(`ILL_ADDR_W + 8),
      .VALID_RESET_LOW(1'b1)
  ) u_ar_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data({m_axi_araddr, m_axi_arlen})
  );

  ar_fields :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_arvalid |-> ((m_axi_arid == '0) && (m_axi_arsize == `ILL_AXI_SIZE_16B) && (m_axi_arburst == `ILL_AXI_BURST_INCR) && (m_axi_arcache == `ILL_AXI_CACHE_NORMAL) && (m_axi_arprot == '0)))
  else $error("%m: read request attributes wrong");

  ar_aligned :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_arvalid |-> ((m_axi_araddr[3:0] == '0) && (int'(m_axi_arlen) <= MAX_LEN)))
  else
    $error(
        "%m: read burst unaligned or too long (addr %h len %0d)",
        $sampled(
            m_axi_araddr
        ),
        $sampled(
            m_axi_arlen
        )
    );

  ar_in_page :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_arvalid |-> (int'(m_axi_araddr[11:4]) + int'(m_axi_arlen) < PAGE_BEATS))
  else $error("%m: read burst at %h crosses 4 KB", $sampled(m_axi_araddr));

  reads_limited :
  assert property (@(posedge aclk) disable iff (!aresetn) (reads_out <= `ILL_AXI_MAX_READS) && (reads_out >= 0))
  else $error("%m: %0d reads outstanding", $sampled(reads_out));

  // Write address channel
  ill_handshake_checker #(
      .DATA_W(`ILL_ADDR_W + 8),
      .VALID_RESET_LOW(1'b1)
  ) u_aw_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data({m_axi_awaddr, m_axi_awlen})
  );

  aw_fields :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_awvalid |-> ((m_axi_awid == '0) && (m_axi_awsize == `ILL_AXI_SIZE_16B) && (m_axi_awburst == `ILL_AXI_BURST_INCR) && (m_axi_awcache == `ILL_AXI_CACHE_NORMAL) && (m_axi_awprot == '0)))
  else $error("%m: write request attributes wrong");

  aw_aligned :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_awvalid |-> ((m_axi_awaddr[3:0] == '0) && (int'(m_axi_awlen) <= MAX_LEN)))
  else
    $error(
        "%m: write burst unaligned or too long (addr %h len %0d)",
        $sampled(
            m_axi_awaddr
        ),
        $sampled(
            m_axi_awlen
        )
    );

  aw_in_page :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_awvalid |-> (int'(m_axi_awaddr[11:4]) + int'(m_axi_awlen) < PAGE_BEATS))
  else $error("%m: write burst at %h crosses 4 KB", $sampled(m_axi_awaddr));

  writes_limited :
  assert property (@(posedge aclk) disable iff (!aresetn) (writes_out <= `ILL_AXI_MAX_WRITES) && (writes_out >= 0))
  else $error("%m: %0d writes outstanding", $sampled(writes_out));

  // Write data channel
  ill_handshake_checker #(
      .DATA_W(`ILL_AXI_DATA_W + `ILL_AXI_STRB_W + 1),
      .VALID_RESET_LOW(1'b1)
  ) u_w_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  w_after_address :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_wvalid |-> (owed_bursts > 0))
  else $error("%m: write beat without a presented address");

  w_last_placed :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_wvalid |-> (m_axi_wlast == (w_beat == int'(owed_len[owed_head]))))
  else
    $error(
        "%m: wlast %0b on beat %0d of a %0d-beat burst",
        $sampled(
            m_axi_wlast
        ),
        $sampled(
            w_beat
        ),
        $sampled(
            owed_len[owed_head]
        ) + 1
    );

  w_strobe_shape :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_wvalid |-> ((m_axi_wstrb == STRB_ALL) || (m_axi_wstrb == STRB_UPPER) || (m_axi_wstrb == STRB_LOWER) || (m_axi_wstrb == '0)))
  else $error("%m: strobe %h", $sampled(m_axi_wstrb));

  // Error abort
  no_read_request_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn) (error_seen && m_axi_arvalid) |-> ar_waiting)
  else $error("%m: new read request after an error");

  no_write_request_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn) (error_seen && m_axi_awvalid) |-> aw_waiting)
  else $error("%m: new write request after an error");

  no_strobe_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn) (error_seen && m_axi_wvalid && (m_axi_wstrb != '0)) |-> (w_before_error && w_waiting))
  else $error("%m: write beat with strobe %h after an error", $sampled(m_axi_wstrb));

  owed_beats_flow :
  assert property (@(posedge aclk) disable iff (!aresetn) (error_seen && (owed_bursts > 0)) |-> m_axi_wvalid)
  else $error("%m: %0d bursts owed after an error and no beat presented", $sampled(owed_bursts));

  responses_taken_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn) error_seen |-> (m_axi_rready && m_axi_bready))
  else $error("%m: a response is refused after an error");

  error_reported_once :
  assert property (@(posedge aclk) disable iff (!aresetn) dma_error |-> (error_seen && !error_reported))
  else $error("%m: error pulse without a new error");

  error_report_prompt :
  assert property (@(posedge aclk) disable iff (!aresetn) (error_now && !error_seen && !job_flush) |-> ##2 dma_error)
  else $error("%m: error not reported two cycles after the response");

  no_done_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn) wr_done |-> !error_seen)
  else $error("%m: write done after an error");

  // Every stored record goes out once, in order, in the lane its strobe marks
  lower_lane_in_order :
  assert property (@(posedge aclk) disable iff (!aresetn) (w_take && lower_lane) |-> ((records_held >= 1) && (m_axi_wdata[`ILL_REC_W-1:0] == lower_expected)))
  else $error("%m: lower lane %h, expected record %h", $sampled(m_axi_wdata[`ILL_REC_W-1:0]), $sampled(lower_expected));

  upper_lane_in_order :
  assert property (@(posedge aclk) disable iff (!aresetn) (w_take && upper_lane) |-> ((records_held >= 1 + int'(lower_lane)) && (m_axi_wdata[`ILL_AXI_DATA_W-1:`ILL_REC_W] == upper_expected)))
  else
    $error(
        "%m: upper lane %h, expected record %h",
        $sampled(
            m_axi_wdata[`ILL_AXI_DATA_W-1:`ILL_REC_W]
        ),
        $sampled(
            upper_expected
        )
    );

  // Quiet means nothing presented, outstanding or owed
  quiet_means_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) dma_quiet |-> (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && (reads_out == 0) && (writes_out == 0) && (owed_bursts == 0)))
  else $error("%m: quiet with traffic pending");

  // Sample stream
  ill_handshake_checker #(
      .DATA_W(`ILL_AXI_DATA_W + 1),
      .VALID_RESET_LOW(1'b1)
  ) u_sample_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_sample_valid),
      .ready(m_sample_ready),
      .data({m_sample_data, m_sample_last})
  );

  sample_buffer_bounded :
  assert property (@(posedge aclk) disable iff (!aresetn) int'(sample_count) <= SAMPLE_DEPTH)
  else $error("%m: sample buffer holds %0d", $sampled(sample_count));

  // Read burst stream inside the unit
  beat_has_burst :
  assert property (@(posedge aclk) disable iff (!aresetn) beat_pending |-> burst_valid)
  else $error("%m: read beat without a queued burst");

  burst_popped_when_valid :
  assert property (@(posedge aclk) disable iff (!aresetn) burst_ready |-> burst_valid)
  else $error("%m: burst queue popped while empty");

  // Beat buffer of the write engine
  beat_buffer_bounded :
  assert property (@(posedge aclk) disable iff (!aresetn) int'(beat_count) <= BEAT_DEPTH)
  else $error("%m: write buffer holds %0d beats", $sampled(beat_count));

  records_wait_for_space :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_record_ready && !error_seen) |-> (int'(beat_count) < BEAT_DEPTH))
  else $error("%m: record ready with the write buffer full");

  error_report_matches :
  assert property (@(posedge aclk) disable iff (!aresetn) dma_error |-> (dma_error_data == error_expected))
  else
    $error("%m: error report %h, expected %h", $sampled(dma_error_data), $sampled(error_expected));

  // The error report reads zero from reset or flush until the first error response
  error_report_cleared :
  assert property (@(posedge aclk) disable iff (!aresetn) !error_seen |-> (dma_error_data == '0))
  else $error("%m: error report %h with no error reported", $sampled(dma_error_data));

endmodule
