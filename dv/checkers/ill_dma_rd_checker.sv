// DMA read request checker

`include "ill_axi_defs.vh"

module ill_dma_rd_checker (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic error_stop,
    input logic error_held,
    input logic s_rd_desc_valid,
    input logic s_rd_desc_ready,
    input logic [`ILL_RDD_W-1:0] s_rd_desc_data,
    input logic [`ILL_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_burst_valid,
    input logic m_burst_ready,
    input logic desc_active,
    input logic line_make,
    input logic line_load,
    input logic [`ILL_ADDR_W-1:0] line_addr,
    input logic [`ILL_RDD_BYTES_W-1:0] line_bytes_m1,
    input logic [`ILL_RDD_BYTES_W-5:0] line_beats_m1,
    input logic split_valid,
    input logic [`ILL_ADDR_W-5:0] split_start,
    input logic split_last,
    input logic issue,
    input logic [4:0] burst_len
);

  localparam int OFFSET_W = $clog2(`ILL_AXI_STRB_W);
  localparam int BEAT_W = `ILL_ADDR_W - OFFSET_W;
  localparam int BYTES_W = `ILL_RDD_BYTES_W;
  localparam int PAGE_BEATS = (1 << `ILL_AXI_BOUNDARY_BITS) / `ILL_AXI_STRB_W;
  localparam int MAX_READS = `ILL_AXI_MAX_READS;
  localparam int SLOTS = 8;
  localparam int ISSUE_LATENCY = 4;
  localparam int LINE_BYTES_MAX = `ILL_RDD_MAX_BYTES;

  logic ar_take;
  logic burst_pop;
  logic desc_load;
  logic [BYTES_W-1:0] desc_bytes;
  logic [`ILL_RDD_LINES_W-1:0] desc_lines;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign burst_pop = m_burst_valid && m_burst_ready;
  assign desc_bytes = s_rd_desc_data[`ILL_RDD_BYTES];
  assign desc_lines = s_rd_desc_data[`ILL_RDD_LINES];
  assign desc_load = s_rd_desc_valid && s_rd_desc_ready && !error_held && (desc_bytes != '0) && (desc_lines != '0);

  function automatic int line_beats(input logic [`ILL_ADDR_W-1:0] addr, input logic [BYTES_W-1:0] bytes);
    logic [`ILL_ADDR_W-1:0] last;
    logic [BEAT_W-1:0] span;
    last = addr + `ILL_ADDR_W'(bytes) - 1'b1;
    span = last[`ILL_ADDR_W-1:OFFSET_W] - addr[`ILL_ADDR_W-1:OFFSET_W];
    return int'(span) + 1;
  endfunction

  // Descriptors taken and not yet fully requested
  logic [`ILL_ADDR_W-1:0] slot_addr[$];
  logic [`ILL_RDD_STRIDE_W-1:0] slot_stride[$];
  logic [BYTES_W-1:0] slot_bytes[$];
  logic [`ILL_RDD_LINES_W-1:0] slot_lines[$];

  // Line being requested
  logic open_active;
  logic [`ILL_ADDR_W-1:0] open_addr;
  logic [`ILL_RDD_STRIDE_W-1:0] open_stride;
  logic [BYTES_W-1:0] open_bytes;
  logic [`ILL_RDD_LINES_W-1:0] open_count;
  logic [BEAT_W-1:0] open_beat;
  int open_left;

  // The next request is due from the open line, or else from the oldest descriptor
  logic due_valid;
  logic [`ILL_ADDR_W-1:0] due_addr;
  logic [`ILL_RDD_STRIDE_W-1:0] due_stride;
  logic [BYTES_W-1:0] due_bytes;
  logic [`ILL_RDD_LINES_W-1:0] due_count;
  logic [BEAT_W-1:0] due_beat;
  int due_left;
  int take_beats;
  int slot_count;

  always_comb begin
    slot_count = slot_addr.size();
    if (open_active) begin
      due_valid = 1'b1;
      due_addr = open_addr;
      due_stride = open_stride;
      due_bytes = open_bytes;
      due_count = open_count;
      due_beat = open_beat;
      due_left = open_left;
    end else begin
      due_valid = (slot_count != 0);
      due_addr = due_valid ? slot_addr[0] : '0;
      due_stride = due_valid ? slot_stride[0] : '0;
      due_bytes = due_valid ? slot_bytes[0] : '0;
      due_count = due_valid ? slot_lines[0] : '0;
      due_beat = due_addr[`ILL_ADDR_W-1:OFFSET_W];
      due_left = due_valid ? line_beats(due_addr, due_bytes) : 0;
    end
    take_beats = int'(m_axi_arlen) + 1;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      slot_addr.delete();
      slot_stride.delete();
      slot_bytes.delete();
      slot_lines.delete();
      open_active <= 1'b0;
    end else begin
      if (ar_take && due_valid) begin
        if (!open_active) begin
          void'(slot_addr.pop_front());
          void'(slot_stride.pop_front());
          void'(slot_bytes.pop_front());
          void'(slot_lines.pop_front());
        end
        open_stride <= due_stride;
        open_bytes <= due_bytes;
        if (take_beats < due_left) begin
          open_active <= 1'b1;
          open_addr <= due_addr;
          open_count <= due_count;
          open_beat <= due_beat + BEAT_W'(take_beats);
          open_left <= due_left - take_beats;
        end else if (due_count != `ILL_RDD_LINES_W'(1)) begin
          open_active <= 1'b1;
          open_addr <= due_addr + `ILL_ADDR_W'(due_stride);
          open_count <= due_count - 1'b1;
          open_beat <= BEAT_W'((due_addr + `ILL_ADDR_W'(due_stride)) >> OFFSET_W);
          open_left <= line_beats(due_addr + `ILL_ADDR_W'(due_stride), due_bytes);
        end else begin
          open_active <= 1'b0;
        end
      end
      if (desc_load) begin
        slot_addr.push_back(s_rd_desc_data[`ILL_RDD_ADDR]);
        slot_stride.push_back(s_rd_desc_data[`ILL_RDD_STRIDE]);
        slot_bytes.push_back(desc_bytes);
        slot_lines.push_back(desc_lines);
      end
    end
  end

  // Count requests taken and not retired, and idle cycles with a line owed
  int outstanding;
  int idle_run;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(ar_take) - int'(burst_pop);
    end
    if (!aresetn || job_flush || !due_valid || m_axi_arvalid || error_stop || (outstanding >= MAX_READS)) begin
      idle_run <= 0;
    end else if (idle_run <= ISSUE_LATENCY) begin
      idle_run <= idle_run + 1;
    end
  end

  // Walk the descriptor as the lines are made, then split each line into bursts
  logic [`ILL_ADDR_W-1:0] walk_addr;
  logic [`ILL_RDD_STRIDE_W-1:0] walk_stride;
  logic [BYTES_W-1:0] walk_bytes;
  logic [`ILL_RDD_LINES_W-1:0] walk_left;
  logic [BEAT_W-1:0] slot_beat;
  int slot_left;
  logic [BEAT_W-1:0] split_beat;
  int split_left;
  logic [BEAT_W-1:0] request_beat;
  int request_beats;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      walk_left <= '0;
    end else if (desc_load) begin
      walk_addr <= s_rd_desc_data[`ILL_RDD_ADDR];
      walk_stride <= s_rd_desc_data[`ILL_RDD_STRIDE];
      walk_bytes <= desc_bytes;
      walk_left <= desc_lines;
    end else if (line_make) begin
      walk_addr <= walk_addr + `ILL_ADDR_W'(walk_stride);
      walk_left <= walk_left - 1'b1;
    end
    if (line_make) begin
      slot_beat <= walk_addr[`ILL_ADDR_W-1:OFFSET_W];
      slot_left <= line_beats(walk_addr, walk_bytes);
    end
    if (line_load) begin
      split_beat <= slot_beat;
      split_left <= slot_left;
    end else if (issue) begin
      split_beat <= split_beat + BEAT_W'(burst_len);
      split_left <= split_left - int'(burst_len);
    end
    if (issue) begin
      request_beat <= split_beat;
      request_beats <= int'(burst_len);
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Bursts
  burst_in_page :
  assert property (m_axi_arvalid |-> ((int'(m_axi_araddr[11:OFFSET_W]) + int'(m_axi_arlen)) < PAGE_BEATS))
  else $error("%m: read burst at %h, %0d beats, crosses 4 KB", $sampled(m_axi_araddr), $sampled(m_axi_arlen) + 1);

  burst_at_most_16 :
  assert property (m_axi_arvalid |-> ((int'(m_axi_arlen) < `ILL_AXI_MAX_BEATS) && (m_axi_araddr[OFFSET_W-1:0] == '0)))
  else $error("%m: read burst at %h with length %0d", $sampled(m_axi_araddr), $sampled(m_axi_arlen));

  reads_outstanding_max :
  assert property (outstanding <= MAX_READS)
  else $error("%m: %0d reads outstanding", $sampled(outstanding));

  requests_follow_descriptors :
  assert property (ar_take |-> (due_valid && (m_axi_araddr[`ILL_ADDR_W-1:OFFSET_W] == due_beat) && (take_beats <= due_left)))
  else $error("%m: burst at %h, %0d beats, expected beat %h with %0d beats left in the line",
              $sampled(m_axi_araddr), $sampled(take_beats), $sampled(due_beat), $sampled(due_left));

  lines_walked :
  assert property (desc_active == (walk_left != '0))
  else $error("%m: descriptor walk active %0b with %0d lines left", $sampled(desc_active), $sampled(walk_left));

  line_from_descriptor :
  assert property (line_make |-> ((line_addr == walk_addr) && (line_bytes_m1 == walk_bytes - 1'b1) &&
                                  ((int'(line_beats_m1) + 1) == line_beats(walk_addr, walk_bytes))))
  else $error("%m: line at %h with %0d beats, expected %h", $sampled(line_addr), $sampled(line_beats_m1) + 1,
              $sampled(walk_addr));

  bursts_follow_lines :
  assert property (split_valid |-> ((split_start == split_beat) && (int'(burst_len) <= split_left)))
  else $error("%m: burst at beat %h of %0d beats, expected beat %h with %0d left", $sampled(split_start),
              $sampled(burst_len), $sampled(split_beat), $sampled(split_left));

  line_beats_sum :
  assert property (split_valid |-> (split_last == (int'(burst_len) == split_left)))
  else $error("%m: last burst flag %0b with %0d of %0d beats", $sampled(split_last), $sampled(burst_len),
              $sampled(split_left));

  request_matches_burst :
  assert property (m_axi_arvalid |-> ((m_axi_araddr[`ILL_ADDR_W-1:OFFSET_W] == request_beat) && ((int'(m_axi_arlen) + 1) == request_beats)))
  else $error("%m: request at %h does not match the burst issued", $sampled(m_axi_araddr));

  no_request_dropped :
  assert property (issue |-> (!m_axi_arvalid || m_axi_arready))
  else $error("%m: burst issued over a waiting request");

  descriptors_tracked :
  assert property (slot_count < SLOTS)
  else $error("%m: %0d descriptors waiting", $sampled(slot_count));

  request_within_latency :
  assert property (idle_run <= ISSUE_LATENCY)
  else $error("%m: a line is owed and no request came for %0d cycles", $sampled(idle_run));

  // Request held until taken
  ill_handshake_checker #(
      .DATA_W(`ILL_ADDR_W + 8)
  ) u_ar_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data({m_axi_araddr, m_axi_arlen})
  );

  // What the proof assumes of the neighbours
  retire_after_request :
  assert property (m_burst_ready |-> (m_burst_valid && (outstanding != 0)))
  else $error("%m: burst retired before its request was taken");

  held_error_stops :
  assert property (error_held |-> error_stop)
  else $error("%m: held error without the stop");

  flush_when_quiet :
  assert property (job_flush |-> ((outstanding == 0) && !m_axi_arvalid))
  else $error("%m: flush with %0d reads outstanding", $sampled(outstanding));

  line_within_limit :
  assert property (s_rd_desc_valid |-> (int'(desc_bytes) <= LINE_BYTES_MAX))
  else $error("%m: descriptor line of %0d bytes", $sampled(desc_bytes));

endmodule
