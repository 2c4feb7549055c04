// DMA record write engine

`include "ill_ste_defs.vh"

module ill_ste_dma_wr (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_stop,
    input wire error_held,
    input wire s_wr_desc_valid,
    output wire s_wr_desc_ready,
    input wire [`ILL_WRD_W-1:0] s_wr_desc_data,
    input wire s_record_valid,
    output wire s_record_ready,
    input wire [`ILL_REC_W-1:0] s_record_data,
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
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire wr_done,
    output wire [`ILL_ADDR_W-1:0] response_addr,
    output wire write_quiet
);

  // Widths
  localparam DATA_W = `ILL_AXI_DATA_W;
  localparam STRB_W = `ILL_AXI_STRB_W;
  localparam REC_W = `ILL_REC_W;
  localparam HALF_STRB_W = STRB_W / 2;
  localparam OFFSET_W = $clog2(STRB_W);
  localparam HALF_BIT = OFFSET_W - 1;
  localparam BEAT_ADDR_W = `ILL_ADDR_W - OFFSET_W;
  localparam PAGE_BEAT_W = `ILL_AXI_BOUNDARY_BITS - OFFSET_W;
  localparam BURST_W = $clog2(`ILL_AXI_MAX_BEATS);
  localparam RECORDS_W = `ILL_KERNEL_IDX_W;
  localparam LEN_W = 8;

  // Two bursts of beats, so one fills while the other drains
  localparam BUFFER_DEPTH = 2 * `ILL_AXI_MAX_BEATS;
  localparam BUFFER_PTR_W = $clog2(BUFFER_DEPTH);
  localparam BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam [BUFFER_COUNT_W-1:0] BUFFER_FULL = BUFFER_DEPTH;

  // Queues
  localparam ADDR_QUEUE_DEPTH = 4;
  localparam ADDR_QUEUE_W = BEAT_ADDR_W + BURST_W + 3;
  localparam DATA_QUEUE_DEPTH = 4;
  localparam DATA_QUEUE_W = BURST_W + 2;
  localparam RESP_QUEUE_DEPTH = `ILL_AXI_MAX_WRITES;
  localparam RESP_QUEUE_W = BEAT_ADDR_W + 1;

  // Strobes
  localparam [STRB_W-1:0] STRB_ALL = {STRB_W{1'b1}};
  localparam [STRB_W-1:0] STRB_UPPER = {{HALF_STRB_W{1'b1}}, {HALF_STRB_W{1'b0}}};
  localparam [STRB_W-1:0] STRB_LOWER = {{HALF_STRB_W{1'b0}}, {HALF_STRB_W{1'b1}}};

  // Job and packer
  reg job_active_reg;
  reg [RECORDS_W-1:0] records_left_reg;
  reg half_reg;
  reg [REC_W-1:0] lower_reg;
  reg job_head_upper_reg;
  reg job_tail_lower_reg;

  // Burst plan
  reg [BEAT_ADDR_W-1:0] plan_beat_reg;
  reg [RECORDS_W-1:0] plan_left_m1_reg;
  reg plan_first_reg;
  reg [BURST_W-1:0] burst_fill_reg;

  // Beat buffer
  reg [DATA_W-1:0] buffer_reg[0:BUFFER_DEPTH-1];
  reg [BUFFER_PTR_W-1:0] buffer_write_ptr_reg;
  reg [BUFFER_PTR_W-1:0] buffer_read_ptr_reg;
  reg [BUFFER_COUNT_W-1:0] buffer_count_reg;

  // Address channel
  reg awvalid_reg;
  reg [BEAT_ADDR_W-1:0] aw_beat_reg;
  reg [BURST_W-1:0] aw_len_m1_reg;

  // Data channel
  reg wvalid_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [STRB_W-1:0] wstrb_reg;
  reg wlast_reg;
  reg [BURST_W-1:0] w_beat_reg;
  reg [STRB_W-1:0] w_strobe;

  // Response channel
  reg bready_reg;
  reg wr_done_reg;

  wire addr_queue_ready;
  wire addr_queue_valid;
  wire [ADDR_QUEUE_W-1:0] addr_queue_data;
  wire data_queue_ready;
  wire data_queue_valid;
  wire [DATA_QUEUE_W-1:0] data_queue_data;
  wire [$clog2(ADDR_QUEUE_DEPTH+1)-1:0] addr_queue_count;
  wire [$clog2(DATA_QUEUE_DEPTH+1)-1:0] data_queue_count;
  wire [$clog2(RESP_QUEUE_DEPTH+1)-1:0] resp_queue_count;
  wire resp_queue_ready;
  wire resp_queue_valid;
  wire [RESP_QUEUE_W-1:0] resp_queue_data;

  // Descriptor
  wire [`ILL_ADDR_W-1:0] desc_base = s_wr_desc_data[`ILL_WRD_ADDR];
  wire [RECORDS_W-1:0] desc_records = s_wr_desc_data[`ILL_WRD_RECORDS];
  wire desc_upper = desc_base[HALF_BIT];
  wire [RECORDS_W:0] desc_span = {1'b0, desc_records} + {{RECORDS_W{1'b0}}, desc_upper} - 1'b1;
  wire desc_ready = error_held || !job_active_reg;
  wire desc_take = s_wr_desc_valid && desc_ready && aresetn;
  wire desc_load = desc_take && !error_held && (desc_records != {RECORDS_W{1'b0}});

  // Records
  wire record_ready = error_held || (job_active_reg && (buffer_count_reg != BUFFER_FULL) && addr_queue_ready);
  wire record_take = s_record_valid && record_ready && aresetn;
  wire record_store = record_take && !error_held;
  wire record_final = (records_left_reg == {{(RECORDS_W - 1) {1'b0}}, 1'b1});
  wire beat_write = record_store && (half_reg || record_final);
  wire [DATA_W-1:0] beat_data = {
    half_reg ? s_record_data : {REC_W{1'b0}}, half_reg ? lower_reg : s_record_data
  };

  // Burst length, limited by the job end and the 4 KB page
  wire page_tail = &plan_beat_reg[PAGE_BEAT_W-1:BURST_W];
  wire [BURST_W-1:0] boundary_m1 = page_tail ? ~plan_beat_reg[BURST_W-1:0] : {BURST_W{1'b1}};
  wire plan_last = (plan_left_m1_reg <= {{(RECORDS_W - BURST_W) {1'b0}}, boundary_m1});
  wire [BURST_W-1:0] burst_len_m1 = plan_last ? plan_left_m1_reg[BURST_W-1:0] : boundary_m1;
  wire [BURST_W:0] burst_len = {1'b0, burst_len_m1} + 1'b1;
  wire burst_done = beat_write && (burst_fill_reg == burst_len_m1);

  // Next burst address, carrying into the page number only past 4 KB
  wire [PAGE_BEAT_W:0] plan_low_next = {1'b0, plan_beat_reg[PAGE_BEAT_W-1:0]} + {{(PAGE_BEAT_W - BURST_W) {1'b0}}, burst_len};
  wire [BEAT_ADDR_W-PAGE_BEAT_W-1:0] plan_page = plan_beat_reg[BEAT_ADDR_W-1:PAGE_BEAT_W];
  wire [BEAT_ADDR_W-PAGE_BEAT_W-1:0] plan_page_next = plan_page + {{(BEAT_ADDR_W - PAGE_BEAT_W - 1) {1'b0}}, plan_low_next[PAGE_BEAT_W]};

  // Queued burst fields
  wire [BEAT_ADDR_W-1:0] queued_beat = addr_queue_data[ADDR_QUEUE_W-1-:BEAT_ADDR_W];
  wire [BURST_W-1:0] queued_len_m1 = addr_queue_data[BURST_W+2:3];
  wire queued_head_upper = addr_queue_data[2];
  wire queued_tail_lower = addr_queue_data[1];
  wire queued_job_last = addr_queue_data[0];
  wire [BURST_W-1:0] owed_len_m1 = data_queue_data[BURST_W+1:2];
  wire owed_head_upper = data_queue_data[1];
  wire owed_tail_lower = data_queue_data[0];

  // Channel handshakes
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire aw_issue = addr_queue_valid && aw_free && resp_queue_ready && data_queue_ready && !error_stop;
  wire w_free = !wvalid_reg || m_axi_wready;
  wire w_load = data_queue_valid && w_free;
  wire w_first = (w_beat_reg == {BURST_W{1'b0}});
  wire w_last = (w_beat_reg == owed_len_m1);
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire b_okay = (m_axi_bresp == `ILL_AXI_RESP_OKAY);

  // Take the descriptor and count its records in
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      job_active_reg <= 1'b0;
      records_left_reg <= {RECORDS_W{1'b0}};
      half_reg <= 1'b0;
    end else if (desc_load) begin
      job_active_reg <= 1'b1;
      records_left_reg <= desc_records;
      half_reg <= desc_upper;
    end else if (record_store) begin
      records_left_reg <= records_left_reg - 1'b1;
      half_reg <= !half_reg;
      if (record_final) begin
        job_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (desc_load) begin
      lower_reg <= {REC_W{1'b0}};
      job_head_upper_reg <= desc_upper;
      job_tail_lower_reg <= !desc_span[0];
    end else if (record_store && !half_reg) begin
      lower_reg <= s_record_data;
    end
  end

  // Advance the burst plan as bursts fill
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      plan_first_reg <= 1'b0;
      burst_fill_reg <= {BURST_W{1'b0}};
    end else if (desc_load) begin
      plan_first_reg <= 1'b1;
      burst_fill_reg <= {BURST_W{1'b0}};
    end else if (burst_done) begin
      plan_first_reg <= 1'b0;
      burst_fill_reg <= {BURST_W{1'b0}};
    end else if (beat_write) begin
      burst_fill_reg <= burst_fill_reg + 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (desc_load) begin
      plan_beat_reg <= desc_base[`ILL_ADDR_W-1:OFFSET_W];
      plan_left_m1_reg <= desc_span[RECORDS_W:1];
    end else if (burst_done) begin
      plan_beat_reg <= {plan_page_next, plan_low_next[PAGE_BEAT_W-1:0]};
      plan_left_m1_reg <= plan_left_m1_reg - {{(RECORDS_W - BURST_W - 1) {1'b0}}, burst_len};
    end
  end

  // Buffer the packed beats
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      buffer_write_ptr_reg <= {BUFFER_PTR_W{1'b0}};
      buffer_read_ptr_reg <= {BUFFER_PTR_W{1'b0}};
      buffer_count_reg <= {BUFFER_COUNT_W{1'b0}};
    end else begin
      if (beat_write) begin
        buffer_write_ptr_reg <= buffer_write_ptr_reg + 1'b1;
      end
      if (w_load) begin
        buffer_read_ptr_reg <= buffer_read_ptr_reg + 1'b1;
      end
      if (beat_write && !w_load) begin
        buffer_count_reg <= buffer_count_reg + 1'b1;
      end else if (w_load && !beat_write) begin
        buffer_count_reg <= buffer_count_reg - 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (beat_write) begin
      buffer_reg[buffer_write_ptr_reg] <= beat_data;
    end
  end

  // Queue each burst once its last beat is buffered
  ill_fifo #(
      .WIDTH(ADDR_QUEUE_W),
      .DEPTH(ADDR_QUEUE_DEPTH)
  ) u_addr_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(burst_done),
      .s_ready(addr_queue_ready),
      .s_data({
        plan_beat_reg,
        burst_len_m1,
        plan_first_reg && job_head_upper_reg,
        plan_last && job_tail_lower_reg,
        plan_last
      }),
      .m_valid(addr_queue_valid),
      .m_ready(aw_issue),
      .m_data(addr_queue_data),
      .count(addr_queue_count)
  );

  // Present the address
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      awvalid_reg <= 1'b0;
    end else if (aw_issue) begin
      awvalid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (aw_issue) begin
      aw_beat_reg   <= queued_beat;
      aw_len_m1_reg <= queued_len_m1;
    end
  end

  // Owe the burst's beats from the cycle its address is presented
  ill_fifo #(
      .WIDTH(DATA_QUEUE_W),
      .DEPTH(DATA_QUEUE_DEPTH)
  ) u_data_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(aw_issue),
      .s_ready(data_queue_ready),
      .s_data({queued_len_m1, queued_head_upper, queued_tail_lower}),
      .m_valid(data_queue_valid),
      .m_ready(w_load && w_last),
      .m_data(data_queue_data),
      .count(data_queue_count)
  );

  // Await the response, keeping the address for an error report
  ill_fifo #(
      .WIDTH(RESP_QUEUE_W),
      .DEPTH(RESP_QUEUE_DEPTH)
  ) u_resp_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(aw_issue),
      .s_ready(resp_queue_ready),
      .s_data({queued_beat, queued_job_last}),
      .m_valid(resp_queue_valid),
      .m_ready(b_take),
      .m_data(resp_queue_data),
      .count(resp_queue_count)
  );

  // Pick the strobe, which is zero for every beat loaded after an error
  always @(*) begin
    w_strobe = STRB_ALL;
    if (error_stop) begin
      w_strobe = {STRB_W{1'b0}};
    end else if (w_first && owed_head_upper) begin
      w_strobe = STRB_UPPER;
    end else if (w_last && owed_tail_lower) begin
      w_strobe = STRB_LOWER;
    end
  end

  // Send the owed beats
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      wvalid_reg <= 1'b0;
      w_beat_reg <= {BURST_W{1'b0}};
    end else if (w_load) begin
      wvalid_reg <= 1'b1;
      w_beat_reg <= w_last ? {BURST_W{1'b0}} : w_beat_reg + 1'b1;
    end else if (m_axi_wready) begin
      wvalid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (w_load) begin
      wdata_reg <= buffer_reg[buffer_read_ptr_reg];
      wstrb_reg <= w_strobe;
      wlast_reg <= w_last;
    end
  end

  // Take every response and report the job's last one
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      bready_reg  <= 1'b0;
      wr_done_reg <= 1'b0;
    end else begin
      bready_reg  <= 1'b1;
      wr_done_reg <= b_take && resp_queue_data[0] && b_okay && !error_stop;
    end
  end

  // Outputs
  assign s_wr_desc_ready = desc_ready && aresetn;
  assign s_record_ready = record_ready && aresetn;
  assign m_axi_awid = {`ILL_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = {aw_beat_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen = {{(LEN_W - BURST_W) {1'b0}}, aw_len_m1_reg};
  assign m_axi_awsize = `ILL_AXI_SIZE_16B;
  assign m_axi_awburst = `ILL_AXI_BURST_INCR;
  assign m_axi_awcache = `ILL_AXI_CACHE_NORMAL;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = awvalid_reg && aresetn;
  assign m_axi_wdata = wdata_reg;
  assign m_axi_wstrb = wstrb_reg;
  assign m_axi_wlast = wlast_reg;
  assign m_axi_wvalid = wvalid_reg && aresetn;
  assign m_axi_bready = bready_reg && aresetn;
  assign wr_done = wr_done_reg && aresetn;
  assign response_addr = {resp_queue_data[RESP_QUEUE_W-1:1], {OFFSET_W{1'b0}}};
  assign write_quiet = !awvalid_reg && !wvalid_reg && !data_queue_valid && !resp_queue_valid;

  // Only the queue valids and readies are used, so the counts are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_counts = |{addr_queue_count, data_queue_count, resp_queue_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
