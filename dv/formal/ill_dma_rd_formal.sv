// DMA read request proof harness

`include "ill_axi_defs.vh"

module ill_dma_rd_formal (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic error_stop,
    input logic error_held,
    input logic s_rd_desc_valid,
    input logic [`ILL_RDD_W-1:0] s_rd_desc_data,
    input logic m_axi_arready,
    input logic m_burst_ready
);

  localparam int OFFSET_W = $clog2(`ILL_AXI_STRB_W);
  localparam int BEAT_W = `ILL_ADDR_W - OFFSET_W;
  localparam int BYTES_W = `ILL_RDD_BYTES_W;
  localparam int LEFT_W = BYTES_W - OFFSET_W + 1;
  localparam int PAGE_BEATS = (1 << `ILL_AXI_BOUNDARY_BITS) / `ILL_AXI_STRB_W;
  localparam int MAX_READS = `ILL_AXI_MAX_READS;
  localparam int OUT_W = $clog2(MAX_READS + 2);

  logic s_rd_desc_ready;
  logic [`ILL_AXI_ID_W-1:0] m_axi_arid;
  logic [`ILL_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_burst_valid;
  logic [`ILL_ADDR_W-1:0] m_burst_addr;
  logic [OFFSET_W-1:0] m_burst_head;
  logic [OFFSET_W-1:0] m_burst_end;
  logic m_burst_spill;
  logic m_burst_first;
  logic m_burst_last;

  ill_dma_rd u_rd (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .error_stop(error_stop),
      .error_held(error_held),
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
      .m_burst_valid(m_burst_valid),
      .m_burst_ready(m_burst_ready),
      .m_burst_addr(m_burst_addr),
      .m_burst_head(m_burst_head),
      .m_burst_end(m_burst_end),
      .m_burst_spill(m_burst_spill),
      .m_burst_first(m_burst_first),
      .m_burst_last(m_burst_last)
  );

  logic ar_take;
  logic burst_pop;
  logic [OUT_W-1:0] outstanding;

  assign ar_take   = m_axi_arvalid && m_axi_arready;
  assign burst_pop = m_burst_valid && m_burst_ready;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  // The realigner retires a burst only after its request was taken, the held error comes with
  // the stop, and the client flushes only once the unit is quiet. A line is at most 16 KB,
  // the longest line a client may ask for.
  localparam int LINE_BYTES_MAX = `ILL_RDD_MAX_BYTES;

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!m_burst_ready || (m_burst_valid && (outstanding != '0)));
      assume (!error_held || error_stop);
      assume (!job_flush || ((outstanding == '0) && !m_axi_arvalid));
      assume (!s_rd_desc_valid || (int'(s_rd_desc_data[`ILL_RDD_BYTES]) <= LINE_BYTES_MAX));
    end
  end

  // Count requests taken and not yet retired
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUT_W'(ar_take) - OUT_W'(burst_pop);
    end
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      burst_in_page : assert (!m_axi_arvalid || ((9'(m_axi_araddr[11:OFFSET_W]) + 9'(m_axi_arlen)) < 9'(PAGE_BEATS)));
      burst_at_most_16 : assert (!m_axi_arvalid || ((m_axi_arlen < 8'(`ILL_AXI_MAX_BEATS)) && (m_axi_araddr[OFFSET_W-1:0] == '0)));
      reads_outstanding_max : assert (int'(outstanding) <= MAX_READS);
    end
  end

  // Walk the descriptor as the lines are made
  logic [BYTES_W-1:0] desc_bytes;
  logic [`ILL_RDD_LINES_W-1:0] desc_lines;
  logic desc_load;
  logic [`ILL_ADDR_W-1:0] walk_addr;
  logic [`ILL_RDD_STRIDE_W-1:0] walk_stride;
  logic [BYTES_W-1:0] walk_bytes;
  logic [`ILL_RDD_LINES_W-1:0] walk_left;

  assign desc_bytes = s_rd_desc_data[`ILL_RDD_BYTES];
  assign desc_lines = s_rd_desc_data[`ILL_RDD_LINES];
  assign desc_load = s_rd_desc_valid && s_rd_desc_ready && !error_held && (desc_bytes != '0) && (desc_lines != '0);

  function automatic logic [LEFT_W-1:0] line_beats(input logic [`ILL_ADDR_W-1:0] addr,
                                                   input logic [BYTES_W-1:0] bytes);
    logic [`ILL_ADDR_W-1:0] last;
    logic [BEAT_W-1:0] span;
    last = addr + `ILL_ADDR_W'(bytes) - 1'b1;
    span = last[`ILL_ADDR_W-1:OFFSET_W] - addr[`ILL_ADDR_W-1:OFFSET_W];
    return LEFT_W'(span) + 1'b1;
  endfunction

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      walk_left <= '0;
    end else if (desc_load) begin
      walk_addr <= s_rd_desc_data[`ILL_RDD_ADDR];
      walk_stride <= s_rd_desc_data[`ILL_RDD_STRIDE];
      walk_bytes <= desc_bytes;
      walk_left <= desc_lines;
    end else if (u_rd.line_make) begin
      walk_addr <= walk_addr + `ILL_ADDR_W'(walk_stride);
      walk_left <= walk_left - 1'b1;
    end
  end

  // Hold the line made, split it into bursts and keep the burst presented
  logic [BEAT_W-1:0] slot_beat;
  logic [LEFT_W-1:0] slot_left;
  logic [BEAT_W-1:0] split_beat;
  logic [LEFT_W-1:0] split_left;
  logic [LEFT_W-1:0] burst_beats;
  logic [BEAT_W-1:0] request_beat;
  logic [LEFT_W-1:0] request_beats;

  assign burst_beats = LEFT_W'(u_rd.burst_len);

  always_ff @(posedge aclk) begin
    if (u_rd.line_make) begin
      slot_beat <= walk_addr[`ILL_ADDR_W-1:OFFSET_W];
      slot_left <= line_beats(walk_addr, walk_bytes);
    end
    if (u_rd.line_load) begin
      split_beat <= slot_beat;
      split_left <= slot_left;
    end else if (u_rd.issue) begin
      split_beat <= split_beat + BEAT_W'(burst_beats);
      split_left <= split_left - burst_beats;
    end
    if (u_rd.issue) begin
      request_beat  <= split_beat;
      request_beats <= burst_beats;
    end
  end

  always_comb begin
    if (started && aresetn) begin
      lines_walked : assert (u_rd.desc_active_reg == (walk_left != '0));
      line_from_descriptor : assert (!u_rd.line_make || ((u_rd.line_addr_reg == walk_addr) && (u_rd.bytes_m1_reg == walk_bytes - 1'b1) && ((LEFT_W'(u_rd.line_beats_m1) + 1'b1) == line_beats(walk_addr, walk_bytes))));
      bursts_follow_lines : assert (!u_rd.split_valid_reg || ((u_rd.split_beat_reg == split_beat) && (burst_beats <= split_left)));
      line_beats_sum : assert (!u_rd.split_valid_reg || (u_rd.split_last == (burst_beats == split_left)));
      request_matches_burst : assert (!m_axi_arvalid || ((m_axi_araddr[`ILL_ADDR_W-1:OFFSET_W] == request_beat) && ((LEFT_W'(m_axi_arlen) + 1'b1) == request_beats)));
      no_request_dropped : assert (!u_rd.issue || !m_axi_arvalid || m_axi_arready);
    end
  end

  // Requests are held until taken
  logic ar_waiting;
  logic [`ILL_ADDR_W-1:0] ar_addr_held;
  logic [7:0] ar_len_held;

  always_ff @(posedge aclk) begin
    ar_waiting <= aresetn && !job_flush && m_axi_arvalid && !m_axi_arready;
    ar_addr_held <= m_axi_araddr;
    ar_len_held <= m_axi_arlen;
  end

  always_comb begin
    if (started && aresetn && ar_waiting) begin
      request_held : assert (m_axi_arvalid && (m_axi_araddr == ar_addr_held) && (m_axi_arlen == ar_len_held));
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      split_at_page : cover (u_rd.issue && u_rd.page_tail && !u_rd.split_last);
      line_spans_bursts : cover (u_rd.issue && u_rd.split_last && !u_rd.split_first_reg);
      lines_back_to_back : cover (u_rd.line_make && u_rd.line_valid_reg && u_rd.split_valid_reg);
      sixteen_outstanding : cover (int'(outstanding) == MAX_READS);
    end
  end

endmodule
