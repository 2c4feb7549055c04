// Beamformer register unit checker

`include "ill_pwb_defs.vh"

module ill_pwb_regs_checker (
    input logic aclk,
    input logic aresetn,
    input logic [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic irq,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`ILL_ADDR_W-1:0] m_job_addr,
    input logic job_done,
    input logic [`ILL_PWB_CODE_W-1:0] done_code,
    input logic push,
    input logic refused,
    input logic flush,
    input logic [`ILL_PWB_QUEUE_COUNT_W-1:0] queue_count,
    input logic job_running,
    input logic queue_halted,
    input logic [`ILL_PWB_COMP_COUNT_W-1:0] record_count,
    input logic [`ILL_PWB_IRQ_W-1:0] irq_status,
    input logic [`ILL_PWB_IRQ_W-1:0] irq_enable
);

  localparam int QUEUE_DEPTH = `ILL_PWB_QUEUE_DEPTH;
  localparam int COMP_DEPTH = `ILL_PWB_COMP_DEPTH;
  localparam int ALIGN_W = `ILL_PWB_DESC_ALIGN_BITS;

  int  addresses_open_reg;
  int  data_open_reg;
  int  reads_open_reg;

  wire aborted = job_done && (done_code == `ILL_PWB_CODE_ABORTED);
  int  queued_jobs;
  int  records_held;

  always_comb begin
    queued_jobs  = int'(queue_count);
    records_held = int'(record_count);
  end

  // Count open transfers
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      addresses_open_reg <= 0;
      data_open_reg <= 0;
      reads_open_reg <= 0;
    end else begin
      addresses_open_reg <= addresses_open_reg + int'(s_axil_awvalid && s_axil_awready)
          - int'(s_axil_bvalid && s_axil_bready);
      data_open_reg <= data_open_reg + int'(s_axil_wvalid && s_axil_wready)
          - int'(s_axil_bvalid && s_axil_bready);
      reads_open_reg <= reads_open_reg + int'(s_axil_arvalid && s_axil_arready)
          - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Reset, with the valids and readies in their handshake checkers
  quiet_in_reset :
  assert property (@(posedge aclk) !aresetn |-> !irq)
  else $error("%m: irq high in reset");

  // Requests from the bus master
  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_AXIL_ADDR_W),
      .READY_RESET_LOW(1'b1)
  ) u_aw_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(s_axil_awvalid),
      .ready(s_axil_awready),
      .data(s_axil_awaddr)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_AXIL_DATA_W),
      .READY_RESET_LOW(1'b1)
  ) u_w_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(s_axil_wvalid),
      .ready(s_axil_wready),
      .data(s_axil_wdata)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_AXIL_ADDR_W),
      .READY_RESET_LOW(1'b1)
  ) u_ar_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(s_axil_arvalid),
      .ready(s_axil_arready),
      .data(s_axil_araddr)
  );

  // Responses
  ill_handshake_checker #(
      .DATA_W(2),
      .VALID_RESET_LOW(1'b1)
  ) u_b_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data(s_axil_bresp)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_AXIL_DATA_W + 2),
      .VALID_RESET_LOW(1'b1)
  ) u_r_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data({s_axil_rdata, s_axil_rresp})
  );

  responses_okay :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (!s_axil_bvalid || (s_axil_bresp == `ILL_AXI_RESP_OKAY)) &&
      (!s_axil_rvalid || (s_axil_rresp == `ILL_AXI_RESP_OKAY)))
  else $error("%m: response other than OKAY");

  // One write and one read at a time
  one_write_open :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (addresses_open_reg >= 0) && (addresses_open_reg <= 1) &&
      (data_open_reg >= 0) && (data_open_reg <= 1))
  else
    $error(
        "%m: %0d write addresses and %0d data words open",
        $sampled(
            addresses_open_reg
        ),
        $sampled(
            data_open_reg
        )
    );

  one_read_open :
  assert property (@(posedge aclk) disable iff (!aresetn) (reads_open_reg >= 0) && (reads_open_reg <= 1))
  else $error("%m: %0d reads open", $sampled(reads_open_reg));

  response_after_write :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_bvalid |-> ((addresses_open_reg == 1) && (data_open_reg == 1)))
  else $error("%m: write response before its address and data");

  data_after_read :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid |-> (reads_open_reg == 1))
  else $error("%m: read data before its address");

  // Submits
  submit_codes :
  assert property (@(posedge aclk) disable iff (!aresetn)
      !(push && refused) && (!push || (queued_jobs < QUEUE_DEPTH)))
  else $error("%m: submit both queued and refused, or queued into a full queue");

  // Queue
  queue_count_in_range :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (queued_jobs <= QUEUE_DEPTH) && (!job_running || (queued_jobs != 0)))
  else $error("%m: queue count %0d, running %0d", $sampled(queue_count), $sampled(job_running));

  start_when_free :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_job_valid |-> (!queue_halted && !job_running && (queued_jobs != 0) && (records_held < COMP_DEPTH)))
  else $error("%m: job offered while halted, running, empty or without a record entry");

  ill_handshake_checker #(
      .DATA_W(`ILL_ADDR_W),
      .VALID_RESET_LOW(1'b1)
  ) u_job_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_job_valid),
      .ready(m_job_ready),
      .data(m_job_addr)
  );

  offer_aligned :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_job_valid |-> (m_job_addr[ALIGN_W-1:0] == '0))
  else $error("%m: job offered at a misaligned address %h", $sampled(m_job_addr));

  done_while_running :
  assert property (@(posedge aclk) disable iff (!aresetn) job_done |-> job_running)
  else $error("%m: job_done with no job running");

  abort_halts :
  assert property (@(posedge aclk) disable iff (!aresetn) aborted |=> queue_halted)
  else $error("%m: abort did not halt the queue");

  flush_keeps_head :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (flush && ((job_running && !job_done) || m_job_valid)) |=>
      (queued_jobs == 1 + int'($past(
      push
  ))))
  else $error("%m: flush left %0d jobs", $sampled(queue_count));

  // Completion records
  record_room_at_done :
  assert property (@(posedge aclk) disable iff (!aresetn) job_done |-> (records_held < COMP_DEPTH))
  else $error("%m: completion with %0d records held", $sampled(records_held));

  record_count_in_range :
  assert property (@(posedge aclk) disable iff (!aresetn) records_held <= COMP_DEPTH)
  else $error("%m: %0d completion records held", $sampled(records_held));

  // Interrupt
  causes_set :
  assert property (@(posedge aclk) disable iff (!aresetn) (job_done || refused) |=> ((!$past(
      job_done
  ) || irq_status[`ILL_PWB_IRQ_DONE]) && (!$past(
      aborted
  ) || irq_status[`ILL_PWB_IRQ_ABORT]) && (!$past(
      refused
  ) || irq_status[`ILL_PWB_IRQ_REFUSED])))
  else $error("%m: event did not set its interrupt cause");

  irq_follows_causes :
  assert property (@(posedge aclk) disable iff (!aresetn) $past(
      aresetn
  ) |-> (irq == $past(
      |(irq_status & irq_enable)
  )))
  else $error("%m: irq does not follow IRQ_STATUS and IRQ_ENABLE by one cycle");

  // Leave reset with irq low, the OR of the cleared registers
  irq_low_after_reset :
  assert property (@(posedge aclk) disable iff (!aresetn) !$past(aresetn) |-> !irq)
  else $error("%m: irq high in the first cycle after reset");

endmodule
