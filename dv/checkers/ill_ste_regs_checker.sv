// Register block checker

`include "ill_ste_defs.vh"

module ill_ste_regs_checker #(
    parameter int BMODE = 0
) (
    input logic aclk,
    input logic aresetn,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`ILL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [`ILL_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic irq,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`ILL_JOB_W-1:0] m_job_data,
    input logic job_done,
    input logic [1:0] job_done_outcome,
    input logic checking,
    input logic entry_start,
    input logic entry_done,
    input logic [`ILL_ENTRY_W-1:0] entry_code,
    input logic queue_push,
    input logic queue_flush,
    input logic [`ILL_QUEUE_COUNT_W-1:0] queue_count,
    input logic queue_running,
    input logic queue_halted,
    input logic [`ILL_IRQ_W-1:0] irq_status,
    input logic [`ILL_IRQ_W-1:0] irq_enable
);

  localparam int QUEUE_DEPTH = `ILL_QUEUE_DEPTH;

  int writes_open_reg;
  int data_open_reg;
  int reads_open_reg;

  // Count open transactions
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      writes_open_reg <= 0;
      data_open_reg   <= 0;
      reads_open_reg  <= 0;
    end else begin
      writes_open_reg <= writes_open_reg + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      data_open_reg <= data_open_reg + int'(s_axil_wvalid && s_axil_wready) - int'(s_axil_bvalid && s_axil_bready);
      reads_open_reg <= reads_open_reg + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Reset, with the response valids in their handshake checkers
  outputs_low_in_reset :
  assert property (@(posedge aclk)
      !aresetn |-> !(s_axil_awready || s_axil_wready || s_axil_arready || irq))
  else $error("%m: AXI4-Lite ready or irq high during reset");

  // Response handshakes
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
      .DATA_W(`ILL_AXIL_DATA_W + 2),
      .VALID_RESET_LOW(1'b1)
  ) u_r_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data({s_axil_rdata, s_axil_rresp})
  );

  write_response_okay :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_bvalid |-> (s_axil_bresp == `ILL_AXI_RESP_OKAY))
  else $error("%m: write response other than OKAY");

  read_response_okay :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid |-> (s_axil_rresp == `ILL_AXI_RESP_OKAY))
  else $error("%m: read response other than OKAY");

  // One write and one read at a time
  one_write :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (writes_open_reg >= 0) && (writes_open_reg <= 1) && (data_open_reg >= 0) && (data_open_reg <= 1))
  else
    $error(
        "%m: %0d addresses and %0d data words open",
        $sampled(
            writes_open_reg
        ),
        $sampled(
            data_open_reg
        )
    );

  one_read :
  assert property (@(posedge aclk) disable iff (!aresetn) (reads_open_reg >= 0) && (reads_open_reg <= 1))
  else $error("%m: %0d reads open", $sampled(reads_open_reg));

  response_after_write :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axil_bvalid |-> ((writes_open_reg == 1) && (data_open_reg == 1)))
  else $error("%m: write response without an address and data");

  read_after_address :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid |-> (reads_open_reg == 1))
  else $error("%m: read data without an address");

  no_write_during_check :
  assert property (@(posedge aclk) disable iff (!aresetn) checking |-> (!s_axil_awready && !s_axil_wready && !s_axil_bvalid))
  else $error("%m: write channel open during the entry check");

  // Entry check
  check_ends_before_response :
  assert property (@(posedge aclk) disable iff (!aresetn) entry_start |=> (checking && !s_axil_bvalid))
  else $error("%m: entry check did not hold the write response");

  check_reports :
  assert property (@(posedge aclk) disable iff (!aresetn) entry_done |-> (checking && (entry_code <= `ILL_ENTRY_MEAN_WINDOW)))
  else $error("%m: entry check ended with code %0d outside a check", $sampled(entry_code));

  mean_rule_bmode_only :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (entry_done && (entry_code == `ILL_ENTRY_MEAN_WINDOW)) |-> (BMODE != 0))
  else $error("%m: rf build rejected a job for its mean window");

  // A queued bmode job has a power-of-two mean window from 16 to 256
  queued_mean_legal :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (m_job_valid && (BMODE != 0)) |-> (m_job_data[`ILL_JOB_MEAN] inside {9'd16, 9'd32, 9'd64, 9'd128, 9'd256}))
  else $error("%m: queued job with mean window %0d", $sampled(m_job_data[`ILL_JOB_MEAN]));

  // The identity registers read their constants
  logic [`ILL_AXIL_ADDR_W-1:0] read_addr_reg;

  always_ff @(posedge aclk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_addr_reg <= s_axil_araddr;
    end
  end

  version_constant :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_axil_rvalid && (read_addr_reg[`ILL_AXIL_ADDR_W-1:2] == `ILL_REG_VERSION >> 2)) |-> (s_axil_rdata == `ILL_VERSION_VALUE))
  else $error("%m: VERSION reads %h", $sampled(s_axil_rdata));

  id_constant :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_axil_rvalid && (read_addr_reg[`ILL_AXIL_ADDR_W-1:2] == `ILL_REG_ID >> 2)) |-> (s_axil_rdata == `ILL_ID_VALUE))
  else $error("%m: ID reads %h", $sampled(s_axil_rdata));

  queued_only_when_accepted :
  assert property (@(posedge aclk) disable iff (!aresetn) queue_push |-> (entry_done && (entry_code == `ILL_ENTRY_OK)))
  else $error("%m: job queued without an accepting check");

  full_queue_rejects :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (entry_done && (queue_count == QUEUE_DEPTH)) |-> (entry_code == `ILL_ENTRY_QUEUE_FULL))
  else $error("%m: job accepted into a full queue");

  push_and_flush_apart :
  assert property (@(posedge aclk) disable iff (!aresetn) !(queue_push && queue_flush))
  else $error("%m: push and flush in one cycle");

  // Queue
  queue_count_in_range :
  assert property (@(posedge aclk) disable iff (!aresetn) (queue_count <= QUEUE_DEPTH) && (!queue_running || (queue_count != 0)))
  else
    $error("%m: queue count %0d with running %0d", $sampled(queue_count), $sampled(queue_running));

  offer_rules :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_job_valid |-> (!queue_running && !queue_halted && (queue_count != 0)))
  else $error("%m: job offered while running, halted or empty");

  ill_handshake_checker #(
      .DATA_W(`ILL_JOB_W)
  ) u_job_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(queue_flush),
      .valid(m_job_valid),
      .ready(m_job_ready),
      .data(m_job_data)
  );

  start_runs :
  assert property (@(posedge aclk) disable iff (!aresetn) (m_job_valid && m_job_ready) |=> queue_running)
  else $error("%m: started job is not running");

  offered_after_queueing :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (queue_push && (queue_count == 0) && !queue_running && !queue_halted && !job_done) |=> m_job_valid)
  else $error("%m: idle engine did not offer a newly queued job");

  // Sequencer inputs
  done_while_running :
  assert property (@(posedge aclk) disable iff (!aresetn)
      job_done |-> (queue_running && ((job_done_outcome == `ILL_OUTCOME_DONE) || (job_done_outcome == `ILL_OUTCOME_ABORTED))))
  else
    $error(
        "%m: job_done with outcome %0d and running %0d",
        $sampled(
            job_done_outcome
        ),
        $sampled(
            queue_running
        )
    );

  abort_halts :
  assert property (@(posedge aclk) disable iff (!aresetn) (job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED)) |=> queue_halted)
  else $error("%m: abort did not halt the queue");

  // Interrupt causes win over a clearing write
  done_cause_set :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (job_done && (job_done_outcome == `ILL_OUTCOME_DONE)) |=> irq_status[`ILL_IRQ_DONE])
  else $error("%m: done cause not set");

  abort_cause_set :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED)) |=> irq_status[`ILL_IRQ_ABORT])
  else $error("%m: abort cause not set");

  abort_leaves_done_cause :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED) && !irq_status[`ILL_IRQ_DONE]) |=> !irq_status[`ILL_IRQ_DONE])
  else $error("%m: abort set the done cause");

  reject_cause_set :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (entry_done && (entry_code != `ILL_ENTRY_OK)) |=> irq_status[`ILL_IRQ_REJECT])
  else $error("%m: reject cause not set");

  idle_cause_set :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (job_done && (queue_count == 1) && !queue_push) |=> irq_status[`ILL_IRQ_IDLE])
  else $error("%m: idle cause not set when the queue emptied");

  irq_registered :
  assert property (@(posedge aclk) disable iff (!aresetn) $past(
      aresetn
  ) |-> (irq == $past(
      |(irq_status & irq_enable)
  )))
  else $error("%m: irq does not follow the enabled causes by one cycle");

endmodule
