// Test plan cover points

`include "ill_ste_defs.vh"

module ill_ste_cover (
    input logic aclk,
    input logic aresetn,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic entry_done,
    input logic [`ILL_ENTRY_W-1:0] entry_code,
    input logic [`ILL_QUEUE_COUNT_W-1:0] queue_count,
    input logic queue_halted,
    input logic queue_resume,
    input logic queue_flush,
    input logic job_done,
    input logic [1:0] job_done_outcome,
    input logic kdesc_valid,
    input logic kdesc_ready,
    input logic [`ILL_KD_W-1:0] kdesc_data,
    input logic peak_valid,
    input logic peak_ready,
    input logic [`ILL_PK_W-1:0] peak_data,
    input logic peak_record_valid,
    input logic peak_record_ready,
    input logic peak_record_has_peak,
    input logic peak_record_zero,
    input logic [`ILL_ACC_W-1:0] peak_record_energy,
    input logic read_issue,
    input logic read_page_tail,
    input logic read_split_last,
    input logic write_issue,
    input logic write_page_tail,
    input logic write_plan_last,
    input logic record_valid,
    input logic record_ready,
    input logic result_valid,
    input logic result_ready
);

  localparam int MAX_READS = `ILL_AXI_MAX_READS;

  logic ar_take;
  logic r_done;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic write_error;
  logic read_error;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign write_error = b_take && (m_axi_bresp != `ILL_AXI_RESP_OKAY);
  assign read_error = m_axi_rvalid && m_axi_rready && (m_axi_rresp != `ILL_AXI_RESP_OKAY);

  // Count outstanding bursts, bursts whose beats are still owed, and a burst cut after its first beat
  int reads_out;
  int writes_out;
  int writes_owed;
  logic w_mid_burst;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      reads_out <= 0;
      writes_out <= 0;
      writes_owed <= 0;
      w_mid_burst <= 1'b0;
    end else begin
      reads_out <= reads_out + int'(ar_take) - int'(r_done);
      writes_out <= writes_out + int'(aw_take) - int'(b_take);
      writes_owed <= writes_owed + int'(aw_take) - int'(w_take && m_axi_wlast);
      if (w_take) begin
        w_mid_burst <= !m_axi_wlast;
      end
    end
  end

  // Peak search
  zero_energy_lag_wins :
  cover property (@(posedge aclk) disable iff (!aresetn)
      peak_record_valid && peak_record_ready && peak_record_has_peak && !peak_record_zero && (peak_record_energy == '0));

  edge_peak :
  cover property (@(posedge aclk) disable iff (!aresetn)
      peak_valid && peak_ready && peak_data[`ILL_PK_EDGE] && !peak_data[`ILL_PK_ZERO]);

  zero_energy_kernel :
  cover property (@(posedge aclk) disable iff (!aresetn) peak_valid && peak_ready && peak_data[`ILL_PK_ZERO]);

  empty_rectangle :
  cover property (@(posedge aclk) disable iff (!aresetn) kdesc_valid && kdesc_ready && kdesc_data[`ILL_KD_EMPTY]);

  // Queue and job control
  queue_full_reject :
  cover property (@(posedge aclk) disable iff (!aresetn) entry_done && (entry_code == `ILL_ENTRY_QUEUE_FULL));

  queue_holds_eight :
  cover property (@(posedge aclk) disable iff (!aresetn) int'(queue_count) == `ILL_QUEUE_DEPTH);

  halt :
  cover property (@(posedge aclk) disable iff (!aresetn) !queue_halted ##1 queue_halted);

  resume_while_halted :
  cover property (@(posedge aclk) disable iff (!aresetn) queue_halted && queue_resume);

  flush_waiting_jobs :
  cover property (@(posedge aclk) disable iff (!aresetn) queue_flush && (queue_count > 1));

  job_aborted :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED));

  // Memory master
  read_burst_split_at_4kb :
  cover property (@(posedge aclk) disable iff (!aresetn) read_issue && read_page_tail && !read_split_last);

  write_burst_split_at_4kb :
  cover property (@(posedge aclk) disable iff (!aresetn) write_issue && write_page_tail && !write_plan_last);

  reads_outstanding_16 :
  cover property (@(posedge aclk) disable iff (!aresetn) reads_out == MAX_READS);

  writes_outstanding_2 :
  cover property (@(posedge aclk) disable iff (!aresetn) writes_out >= 2);

  read_error_response :
  cover property (@(posedge aclk) disable iff (!aresetn) read_error);

  write_error_burst_part_sent :
  cover property (@(posedge aclk) disable iff (!aresetn) write_error && w_mid_burst);

  write_error_beats_owed :
  cover property (@(posedge aclk) disable iff (!aresetn) write_error && (writes_owed > 0));

  // Output stalls
  write_data_stall :
  cover property (@(posedge aclk) disable iff (!aresetn) m_axi_wvalid && !m_axi_wready);

  record_output_stall :
  cover property (@(posedge aclk) disable iff (!aresetn) record_valid && !record_ready);

  result_output_stall :
  cover property (@(posedge aclk) disable iff (!aresetn) result_valid && !result_ready);

endmodule

bind ill_ste_top ill_ste_cover u_cover (
    .aclk(aclk),
    .aresetn(aresetn),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp(m_axi_bresp),
    .entry_done(u_regs.entry_done),
    .entry_code(u_regs.entry_code),
    .queue_count(u_regs.queue_count),
    .queue_halted(u_regs.queue_halted),
    .queue_resume(u_regs.resume),
    .queue_flush(u_regs.flush),
    .job_done(job_done),
    .job_done_outcome(job_done_outcome),
    .kdesc_valid(kdesc_valid),
    .kdesc_ready(kdesc_ready),
    .kdesc_data(kdesc_data),
    .peak_valid(peak_valid),
    .peak_ready(peak_ready),
    .peak_data(peak_data),
    .peak_record_valid(u_peak.record_valid),
    .peak_record_ready(u_peak.record_ready),
    .peak_record_has_peak(u_peak.record_has_peak),
    .peak_record_zero(u_peak.record_zero),
    .peak_record_energy(u_peak.record_energy[`ILL_ACC_W-1:0]),
    .read_issue(u_dma.u_rd.issue),
    .read_page_tail(u_dma.u_rd.page_tail),
    .read_split_last(u_dma.u_rd.split_last),
    .write_issue(u_dma.u_wr.burst_done),
    .write_page_tail(u_dma.u_wr.page_tail),
    .write_plan_last(u_dma.u_wr.plan_last),
    .record_valid(record_valid),
    .record_ready(record_ready),
    .result_valid(result_valid),
    .result_ready(result_ready)
);
