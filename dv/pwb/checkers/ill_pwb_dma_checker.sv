// Beamformer DMA checker

`include "ill_pwb_defs.vh"

module ill_pwb_dma_checker (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_desc_valid,
    input logic s_desc_ready,
    input logic [`ILL_ADDR_W-1:0] s_desc_addr,
    input logic m_desc_beat_valid,
    input logic m_desc_beat_last,
    input logic s_fill_valid,
    input logic s_fill_ready,
    input logic [`ILL_PWB_FD_W-1:0] s_fill_data,
    input logic m_chw_valid,
    input logic m_chw_half,
    input logic [`ILL_PWB_CHANNEL_W-1:0] m_chw_channel,
    input logic [`ILL_PWB_WORD_IDX_W-1:0] m_chw_word,
    input logic fill_done,
    input logic s_seg_valid,
    input logic s_seg_ready,
    input logic [`ILL_PWB_SD_W-1:0] s_seg_data,
    input logic [`ILL_PWB_LANES-1:0] s_pix_valid,
    input logic [`ILL_PWB_LANES-1:0] s_pix_ready,
    input logic out_done,
    input logic dma_error,
    input logic [`ILL_PWB_ERR_W-1:0] dma_error_data,
    input logic dma_quiet,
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
    input logic m_axi_bready
);

  localparam int ADDR_W = `ILL_ADDR_W;
  localparam int END_W = ADDR_W + 1;
  localparam int OFFSET_W = $clog2(`ILL_AXI_STRB_W);
  localparam int BEAT_BYTES = `ILL_AXI_STRB_W;
  localparam int PAGE_BEATS = (1 << `ILL_AXI_BOUNDARY_BITS) / BEAT_BYTES;
  localparam int MAX_BEATS = `ILL_AXI_MAX_BEATS;
  localparam int MAX_READS = `ILL_AXI_MAX_READS;
  localparam int MAX_WRITES = `ILL_AXI_MAX_WRITES;
  localparam int CHANNELS = `ILL_PWB_CHANNELS;
  localparam int WORD_SAMPLES = `ILL_PWB_WORD_SAMPLES;
  localparam int WORD_MASK = `ILL_PWB_CHAN_WORDS - 1;
  localparam int DESC_BYTES = `ILL_PWB_DESC_BYTES;
  localparam int DESC_BEATS = `ILL_PWB_DESC_BEATS;
  localparam int SPLIT_BYTES = 256;
  localparam int MAX_SEGMENT_BURSTS = 2 * ((2 * `ILL_PWB_MAX_ROWS) / SPLIT_BYTES + 2);
  localparam int DONE_LATENCY = 4;
  localparam int REPORT_LATENCY = 4;

  typedef logic [ADDR_W-1:0] addr_t;

  // An area may end at the top of the address space, so ends carry one more bit.
  typedef logic [END_W-1:0] end_t;

  // Handshakes
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic desc_take;
  logic fill_take;
  logic seg_take;
  logic read_error_now;
  logic write_error_now;
  logic error_now;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign desc_take = s_desc_valid && s_desc_ready;
  assign fill_take = s_fill_valid && s_fill_ready;
  assign seg_take = s_seg_valid && s_seg_ready;
  assign read_error_now = r_take && (m_axi_rresp != `ILL_AXI_RESP_OKAY);
  assign write_error_now = b_take && (m_axi_bresp != `ILL_AXI_RESP_OKAY);
  assign error_now = read_error_now || write_error_now;

  // Requests left waiting, outstanding bursts and the error
  logic ar_waiting;
  logic aw_waiting;
  logic w_waiting;
  logic error_seen;
  logic error_reported;
  int reads_out;
  int writes_out;
  int error_age;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      w_waiting <= 1'b0;
      reads_out <= 0;
      writes_out <= 0;
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      w_waiting <= m_axi_wvalid && !m_axi_wready;
      reads_out <= reads_out + int'(ar_take) - int'(r_take && m_axi_rlast);
      writes_out <= writes_out + int'(aw_take) - int'(b_take);
    end
  end

  // Count write bursts taken
  int aw_issued;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      aw_issued <= 0;
    end else begin
      aw_issued <= aw_issued + int'(aw_take);
    end
  end

  // Count write bursts whose last beat was taken
  int w_bursts_ended;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      w_bursts_ended <= 0;
    end else begin
      w_bursts_ended <= w_bursts_ended + int'(w_take && m_axi_wlast);
    end
  end

  // Expected write bursts of each pass, lanes alternating from lane 0
  addr_t aw_owed_addr[$];
  int aw_owed_len[$];
  logic aw_owed_out_last_q[$];
  addr_t wq_addr[$];
  int wq_len[$];
  addr_t wq_lo[$];
  end_t wq_hi[$];
  int w_beat;
  int w_bursts_started;
  int aw_presented;
  logic aw_owed_out_last;
  logic [`ILL_AXI_STRB_W-1:0] w_expected_strb;
  logic w_known;

  always_comb begin
    aw_owed_out_last = (aw_owed_out_last_q.size() != 0) ? aw_owed_out_last_q[0] : 1'b0;
    w_known = (wq_addr.size() != 0);
    w_expected_strb = '0;
    if (w_known) begin
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        addr_t byte_addr;
        byte_addr = ((wq_addr[0] >> OFFSET_W) + addr_t'(w_beat)) * BEAT_BYTES + addr_t'(byte_index);
        w_expected_strb[byte_index] = (byte_addr >= wq_lo[0]) && (byte_addr < wq_hi[0]);
      end
    end
    aw_presented = aw_issued + int'(m_axi_awvalid);
  end

  task automatic add_pass(input addr_t start0, input addr_t start1, input logic lane1, input int rows,
                          input logic job_last);
    end_t cursor[2];
    end_t stop[2];
    logic active[2];
    int turn;
    int lane;
    int bursts;
    // Refuse a segment with unknown fields, which no loop over its bursts could end
    if ($isunknown({start0, start1, lane1, rows, job_last})) begin
      $error("%m: segment accepted with unknown fields");
      return;
    end
    bursts = 0;
    cursor[0] = start0;
    cursor[1] = start1;
    stop[0] = end_t'(start0) + end_t'(2 * rows);
    stop[1] = end_t'(start1) + end_t'(2 * rows);
    active[0] = 1'b1;
    active[1] = lane1;
    turn = 0;
    while (active[0] || active[1]) begin
      end_t block_end;
      end_t burst_end;
      lane = (active[1] && (!active[0] || (turn == 1))) ? 1 : 0;
      block_end = ((cursor[lane] / SPLIT_BYTES) + 1) * SPLIT_BYTES;
      burst_end = (stop[lane] < block_end) ? stop[lane] : block_end;
      aw_owed_addr.push_back(addr_t'((cursor[lane] >> OFFSET_W) << OFFSET_W));
      aw_owed_len.push_back(int'(((burst_end - 1) >> OFFSET_W) - (cursor[lane] >> OFFSET_W)));
      wq_addr.push_back(addr_t'((cursor[lane] >> OFFSET_W) << OFFSET_W));
      wq_len.push_back(int'(((burst_end - 1) >> OFFSET_W) - (cursor[lane] >> OFFSET_W)));
      wq_lo.push_back(addr_t'(cursor[lane]));
      wq_hi.push_back(burst_end);
      cursor[lane] = burst_end;
      if (burst_end == stop[lane]) begin
        active[lane] = 1'b0;
      end
      aw_owed_out_last_q.push_back(job_last && !active[0] && !active[1]);
      turn = 1 - lane;
      bursts++;
      if (bursts > MAX_SEGMENT_BURSTS) begin
        $error("%m: segment of %0d rows cut into more than %0d bursts", rows, MAX_SEGMENT_BURSTS);
        break;
      end
    end
  endtask

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      aw_owed_addr.delete();
      aw_owed_len.delete();
      aw_owed_out_last_q.delete();
      wq_addr.delete();
      wq_len.delete();
      wq_lo.delete();
      wq_hi.delete();
      w_beat <= 0;
      w_bursts_started <= 0;
    end else begin
      if (aw_take && (aw_owed_addr.size() != 0)) begin
        void'(aw_owed_addr.pop_front());
        void'(aw_owed_len.pop_front());
        void'(aw_owed_out_last_q.pop_front());
      end
      if (w_take && w_known) begin
        if (m_axi_wlast) begin
          w_beat <= 0;
          void'(wq_addr.pop_front());
          void'(wq_len.pop_front());
          void'(wq_lo.pop_front());
          void'(wq_hi.pop_front());
        end else begin
          w_beat <= w_beat + 1;
        end
        if (w_beat == 0) begin
          w_bursts_started <= w_bursts_started + 1;
        end
      end
      if (seg_take) begin
        add_pass(s_seg_data[`ILL_PWB_SD_ADDR0], s_seg_data[`ILL_PWB_SD_ADDR1], s_seg_data[`ILL_PWB_SD_LANE1],
                 int'(s_seg_data[`ILL_PWB_SD_ROWS]), s_seg_data[`ILL_PWB_SD_JOB_LAST]);
      end
    end
  end

  // Burst address of every outstanding read and write, for the error report
  addr_t read_addr[$];
  int read_beats[$];
  addr_t write_addr[$];
  logic write_out_last[$];
  int read_beat;
  addr_t read_head_addr;
  addr_t write_head_addr;
  logic write_head_last;

  always_comb begin
    read_head_addr = (read_addr.size() != 0) ? read_addr[0] : '0;
    write_head_addr = (write_addr.size() != 0) ? write_addr[0] : '0;
    write_head_last = (write_out_last.size() != 0) ? write_out_last[0] : 1'b0;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      read_addr.delete();
      read_beats.delete();
      write_addr.delete();
      write_out_last.delete();
      read_beat <= 0;
    end else begin
      if (r_take && (read_addr.size() != 0)) begin
        if (m_axi_rlast) begin
          void'(read_addr.pop_front());
          void'(read_beats.pop_front());
          read_beat <= 0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end
      if (ar_take) begin
        read_addr.push_back(m_axi_araddr);
        read_beats.push_back(int'(m_axi_arlen) + 1);
      end
      if (b_take && (write_addr.size() != 0)) begin
        void'(write_addr.pop_front());
        void'(write_out_last.pop_front());
      end
      if (aw_take) begin
        write_addr.push_back(m_axi_awaddr);
        write_out_last.push_back(aw_owed_out_last);
      end
    end
  end

  // First error of the job and its report
  logic [`ILL_PWB_ERR_W-1:0] error_expected;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      error_seen <= 1'b0;
      error_reported <= 1'b0;
      error_age <= 0;
    end else begin
      if (error_now && !error_seen) begin
        error_seen <= 1'b1;
        error_expected[`ILL_PWB_ERR_WRITE] <= !read_error_now;
        error_expected[`ILL_PWB_ERR_RESP] <= read_error_now ? m_axi_rresp : m_axi_bresp;
        error_expected[`ILL_PWB_ERR_ADDR] <= read_error_now ? read_head_addr : write_head_addr;
      end
      if (error_seen && !error_reported) begin
        error_age <= error_age + 1;
      end
      if (dma_error) begin
        error_reported <= 1'b1;
      end
    end
  end

  // Response owed to the job end
  logic out_due;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      out_due <= 1'b0;
    end else begin
      out_due <= b_take && write_head_last && !error_seen && !error_now;
    end
  end

  // Read requests in arrival order, split into lines for the bursts
  addr_t rq_addr[$];
  int rq_stride[$];
  int rq_bytes[$];
  int rq_lines[$];
  int rq_line;
  addr_t rq_next_beat;
  logic rq_started;

  logic [9:0] fill_count_field;
  int fill_count;
  logic fill_empty;

  always_comb begin
    fill_count_field = s_fill_data[`ILL_PWB_FD_COUNT];
    fill_count = int'(fill_count_field);
    fill_empty = s_fill_data[`ILL_PWB_FD_EMPTY];
  end

  // Beats of the line the next burst belongs to
  addr_t line_first_beat;
  addr_t line_last_beat;
  addr_t burst_beat;
  int burst_beats;
  logic line_known;

  always_comb begin
    line_known = (rq_addr.size() != 0);
    line_first_beat = '0;
    line_last_beat = '0;
    if (line_known) begin
      line_first_beat = (rq_addr[0] + addr_t'(rq_line) * addr_t'(rq_stride[0])) >> OFFSET_W;
      line_last_beat = (rq_addr[0] + addr_t'(rq_line) * addr_t'(rq_stride[0]) + addr_t'(rq_bytes[0]) - 1'b1) >> OFFSET_W;
    end
    burst_beat = m_axi_araddr >> OFFSET_W;
    burst_beats = int'(m_axi_arlen) + 1;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      rq_addr.delete();
      rq_stride.delete();
      rq_bytes.delete();
      rq_lines.delete();
      rq_line <= 0;
      rq_started <= 1'b0;
    end else begin
      if (ar_take && line_known) begin
        if ((burst_beat + addr_t'(burst_beats - 1)) == line_last_beat) begin
          rq_started <= 1'b0;
          if (rq_line + 1 == rq_lines[0]) begin
            rq_line <= 0;
            void'(rq_addr.pop_front());
            void'(rq_stride.pop_front());
            void'(rq_bytes.pop_front());
            void'(rq_lines.pop_front());
          end else begin
            rq_line <= rq_line + 1;
          end
        end else begin
          rq_started <= 1'b1;
          rq_next_beat <= burst_beat + addr_t'(burst_beats);
        end
      end
      if (desc_take) begin
        rq_addr.push_back(s_desc_addr);
        rq_stride.push_back(0);
        rq_bytes.push_back(DESC_BYTES);
        rq_lines.push_back(1);
      end
      if (fill_take && !fill_empty) begin
        rq_addr.push_back(s_fill_data[`ILL_PWB_FD_ADDR]);
        rq_stride.push_back(int'(s_fill_data[`ILL_PWB_FD_STRIDE]));
        rq_bytes.push_back(2 * fill_count);
        rq_lines.push_back(CHANNELS);
      end
    end
  end

  // Returning data in request order: descriptor beats or fill words. A fill
  // leaves the queue with its last word and then owes its done pulse.
  logic dq_fill[$];
  logic dq_empty[$];
  logic dq_half[$];
  int dq_word0[$];
  int dq_line_words[$];
  int dq_seen;
  int dq_channel;
  int dq_word;
  int done_owed;
  int done_wait;
  int fills_taken;
  int fills_done;
  logic dq_known;
  logic dq_head_fill;
  logic dq_head_empty;
  logic dq_pop;
  logic dq_fill_end;
  int dq_expected;

  always_comb begin
    dq_known = (dq_fill.size() != 0);
    dq_head_fill = dq_known && dq_fill[0];
    dq_head_empty = dq_head_fill && dq_empty[0];
    dq_expected = 0;
    if (dq_head_fill && !dq_head_empty) begin
      dq_expected = CHANNELS * dq_line_words[0];
    end
    dq_fill_end = dq_head_empty || (m_chw_valid && dq_head_fill && (dq_seen + 1 == dq_expected));
    dq_pop = dq_fill_end || (m_desc_beat_valid && dq_known && !dq_head_fill && m_desc_beat_last);
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      dq_fill.delete();
      dq_empty.delete();
      dq_half.delete();
      dq_word0.delete();
      dq_line_words.delete();
      dq_seen <= 0;
      dq_channel <= 0;
      dq_word <= 0;
      done_owed <= 0;
      done_wait <= 0;
      fills_taken <= 0;
      fills_done <= 0;
    end else begin
      if (dq_pop) begin
        dq_seen <= 0;
        dq_channel <= 0;
        dq_word <= 0;
        void'(dq_fill.pop_front());
        void'(dq_empty.pop_front());
        void'(dq_half.pop_front());
        void'(dq_word0.pop_front());
        void'(dq_line_words.pop_front());
      end else if (m_desc_beat_valid && dq_known && !dq_head_fill) begin
        dq_seen <= dq_seen + 1;
      end else if (m_chw_valid && dq_head_fill) begin
        dq_seen <= dq_seen + 1;
        if (dq_word + 1 == dq_line_words[0]) begin
          dq_word <= 0;
          dq_channel <= dq_channel + 1;
        end else begin
          dq_word <= dq_word + 1;
        end
      end
      if (desc_take) begin
        dq_fill.push_back(1'b0);
        dq_empty.push_back(1'b0);
        dq_half.push_back(1'b0);
        dq_word0.push_back(0);
        dq_line_words.push_back(0);
      end
      if (fill_take) begin
        dq_fill.push_back(1'b1);
        dq_empty.push_back(fill_empty);
        dq_half.push_back(s_fill_data[`ILL_PWB_FD_HALF]);
        dq_word0.push_back(int'(s_fill_data[`ILL_PWB_FD_KSTART]) / WORD_SAMPLES);
        dq_line_words.push_back((fill_count + WORD_SAMPLES - 1) / WORD_SAMPLES);
        fills_taken <= fills_taken + 1;
      end
      done_owed <= done_owed + int'(dq_fill_end) - int'(fill_done);
      fills_done <= fills_done + int'(fill_done);
      if ((done_owed != 0) && !fill_done) begin
        done_wait <= done_wait + 1;
      end else begin
        done_wait <= 0;
      end
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Reset, with the request valids in their handshake checkers
  outputs_low_in_reset :
  assert property (disable iff (1'b0) !aresetn |-> !(s_desc_ready || s_fill_ready || s_seg_ready || (|s_pix_ready) ||
                                                   m_desc_beat_valid || m_chw_valid || m_axi_rready || m_axi_bready))
  else $error("%m: a valid or ready output is high in reset");

  // Request channels
  ar_fixed_fields :
  assert property (m_axi_arvalid |-> ((m_axi_arid == '0) && (m_axi_arsize == `ILL_AXI_SIZE_16B) &&
                                      (m_axi_arburst == `ILL_AXI_BURST_INCR) &&
                                      (m_axi_arcache == `ILL_AXI_CACHE_NORMAL) && (m_axi_arprot == '0)))
  else $error("%m: read request with a wrong id, size, burst, cache or prot");

  aw_fixed_fields :
  assert property (m_axi_awvalid |-> ((m_axi_awid == '0) && (m_axi_awsize == `ILL_AXI_SIZE_16B) &&
                                      (m_axi_awburst == `ILL_AXI_BURST_INCR) &&
                                      (m_axi_awcache == `ILL_AXI_CACHE_NORMAL) && (m_axi_awprot == '0)))
  else $error("%m: write request with a wrong id, size, burst, cache or prot");

  ar_burst_shape :
  assert property (m_axi_arvalid |-> ((m_axi_araddr[OFFSET_W-1:0] == '0) && (int'(m_axi_arlen) < MAX_BEATS) &&
                                      ((int'(m_axi_araddr[11:OFFSET_W]) + int'(m_axi_arlen)) < PAGE_BEATS)))
  else $error("%m: read burst at %h with %0d beats", $sampled(m_axi_araddr), $sampled(m_axi_arlen) + 1);

  aw_burst_shape :
  assert property (m_axi_awvalid |-> ((m_axi_awaddr[OFFSET_W-1:0] == '0) && (int'(m_axi_awlen) < MAX_BEATS) &&
                                      ((int'(m_axi_awaddr[11:OFFSET_W]) + int'(m_axi_awlen)) < PAGE_BEATS)))
  else $error("%m: write burst at %h with %0d beats", $sampled(m_axi_awaddr), $sampled(m_axi_awlen) + 1);

  // Requests held until taken
  ill_handshake_checker #(
      .DATA_W(ADDR_W + 8),
      .VALID_RESET_LOW(1'b1)
  ) u_ar_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data({m_axi_araddr, m_axi_arlen})
  );

  ill_handshake_checker #(
      .DATA_W(ADDR_W + 8),
      .VALID_RESET_LOW(1'b1)
  ) u_aw_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data({m_axi_awaddr, m_axi_awlen})
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_AXI_DATA_W + `ILL_AXI_STRB_W + 1),
      .VALID_RESET_LOW(1'b1)
  ) u_w_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  reads_outstanding_max :
  assert property (reads_out <= MAX_READS)
  else $error("%m: %0d reads outstanding", $sampled(reads_out));

  writes_outstanding_max :
  assert property (writes_out <= MAX_WRITES)
  else $error("%m: %0d writes outstanding", $sampled(writes_out));

  // Read bursts stay inside the line of their request
  read_burst_in_line :
  assert property (ar_take |-> (line_known && (burst_beat >= line_first_beat) &&
                                ((burst_beat + addr_t'(burst_beats - 1)) <= line_last_beat) &&
                                (!rq_started || (burst_beat == rq_next_beat))))
  else $error("%m: read burst at %h, %0d beats, outside line beats %h to %h", $sampled(m_axi_araddr),
              $sampled(burst_beats), $sampled(line_first_beat), $sampled(line_last_beat));

  // Write bursts follow the passes
  write_burst_expected :
  assert property (aw_take |-> ((aw_owed_addr.size() != 0) && (m_axi_awaddr == aw_owed_addr[0]) &&
                                (int'(m_axi_awlen) == aw_owed_len[0])))
  else $error("%m: write burst at %h, %0d beats, not the next burst of the passes", $sampled(m_axi_awaddr),
              $sampled(m_axi_awlen) + 1);

  w_after_address :
  assert property (m_axi_wvalid && !w_waiting && (w_beat == 0) |-> (w_bursts_started < aw_presented))
  else $error("%m: write data of burst %0d before its address", $sampled(w_bursts_started));

  w_last_placed :
  assert property (w_take |-> (w_known && (m_axi_wlast == (w_beat == wq_len[0]))))
  else $error("%m: WLAST %0b on beat %0d", $sampled(m_axi_wlast), $sampled(w_beat));

  w_strobes :
  assert property (w_take && !error_seen |-> (m_axi_wstrb == w_expected_strb))
  else $error("%m: strobes %h, expected %h", $sampled(m_axi_wstrb), $sampled(w_expected_strb));

  // Errors
  no_read_after_error :
  assert property (error_seen |-> (!m_axi_arvalid || ar_waiting))
  else $error("%m: new read request after an error");

  no_write_after_error :
  assert property (error_seen |-> (!m_axi_awvalid || aw_waiting))
  else $error("%m: new write request after an error");

  owed_beats_without_strobes :
  assert property (error_seen && m_axi_wvalid && !w_waiting |-> (m_axi_wstrb == '0))
  else $error("%m: write beat with strobes %h after an error", $sampled(m_axi_wstrb));

  owed_beats_flow :
  assert property (error_seen && (aw_presented > w_bursts_ended) |-> m_axi_wvalid)
  else $error("%m: %0d write bursts owe beats after an error and no beat is presented",
              $sampled(aw_presented - w_bursts_ended));

  responses_taken_after_error :
  assert property (error_seen |-> (m_axi_rready && m_axi_bready))
  else $error("%m: rready %0b and bready %0b after an error", $sampled(m_axi_rready), $sampled(m_axi_bready));

  error_reported_once :
  assert property (dma_error |-> (error_seen && !error_reported))
  else $error("%m: error report without a new error");

  error_report_contents :
  assert property (dma_error |-> (dma_error_data == error_expected))
  else $error("%m: error report %h, expected %h", $sampled(dma_error_data), $sampled(error_expected));

  error_report_in_time :
  assert property (error_age <= REPORT_LATENCY)
  else $error("%m: no error report %0d cycles after the error", $sampled(error_age));

  quiet_means_idle :
  assert property (dma_quiet |-> ((reads_out == 0) && !m_axi_arvalid && (writes_out == 0) && !m_axi_awvalid &&
                                  !m_axi_wvalid && (!error_seen || error_reported || dma_error)))
  else $error("%m: quiet with %0d reads and %0d writes outstanding", $sampled(reads_out), $sampled(writes_out));

  flush_when_quiet :
  assert property (job_flush |-> ((reads_out == 0) && (writes_out == 0)))
  else $error("%m: flush with %0d reads and %0d writes outstanding", $sampled(reads_out), $sampled(writes_out));

  // Descriptor beats and fill words
  desc_beats_counted :
  assert property (m_desc_beat_valid && !error_seen |-> (dq_known && !dq_head_fill &&
                                                        (m_desc_beat_last == (dq_seen == DESC_BEATS - 1))))
  else $error("%m: descriptor beat %0d out of place", $sampled(dq_seen));

  chw_word_placed :
  assert property (m_chw_valid && !error_seen |-> (dq_head_fill && (dq_seen < dq_expected) &&
                                                  (m_chw_half == dq_half[0]) && (int'(m_chw_channel) == dq_channel) &&
                                                  (int'(m_chw_word) == ((dq_word0[0] + dq_word) & WORD_MASK))))
  else $error("%m: word channel %0d word %0d, expected channel %0d word %0d of %0d", $sampled(m_chw_channel),
              $sampled(m_chw_word), $sampled(dq_channel), $sampled(dq_word), $sampled(dq_expected));

  fill_done_owed :
  assert property (fill_done && !error_seen |-> (done_owed != 0))
  else $error("%m: fill done before the fill's %0d words were written", $sampled(dq_expected));

  fill_done_in_time :
  assert property (!error_seen |-> (done_wait <= DONE_LATENCY))
  else $error("%m: fill complete and no fill done for %0d cycles", $sampled(done_wait));

  fills_done_at_most_taken :
  assert property (fills_done <= fills_taken)
  else $error("%m: %0d fills done of %0d taken", $sampled(fills_done), $sampled(fills_taken));

  out_done_at_last_response :
  assert property (out_done == out_due)
  else $error("%m: out done %0b, expected %0b", $sampled(out_done), $sampled(out_due));

endmodule
