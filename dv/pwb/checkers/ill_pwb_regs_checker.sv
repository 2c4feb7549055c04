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

  // Follow the bus writes, which act once both halves are in
  logic [`ILL_PWB_AXIL_ADDR_W-1:0] bus_addr_reg;
  logic [`ILL_PWB_AXIL_DATA_W-1:0] bus_data_reg;
  logic bus_addr_in_reg;
  logic bus_data_in_reg;
  logic [`ILL_ADDR_W-`ILL_PWB_AXIL_DATA_W-1:0] submit_high_reg;
  logic [`ILL_PWB_AXIL_ADDR_W-1:0] bus_offset;
  logic bus_write;
  logic bus_submit;
  logic bus_flush;
  logic bus_pop;

  assign bus_offset = {bus_addr_reg[`ILL_PWB_AXIL_ADDR_W-1:2], 2'b00};
  assign bus_write = bus_addr_in_reg && bus_data_in_reg;
  assign bus_submit = bus_write && (bus_offset == `ILL_PWB_REG_SUBMIT_LO);
  assign bus_flush = bus_write && (bus_offset == `ILL_PWB_REG_CTRL) && bus_data_reg[`ILL_PWB_CTRL_FLUSH];
  assign bus_pop = bus_write && (bus_offset == `ILL_PWB_REG_CTRL) && bus_data_reg[`ILL_PWB_CTRL_POP];

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      bus_addr_in_reg <= 1'b0;
      bus_data_in_reg <= 1'b0;
      submit_high_reg <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        bus_addr_in_reg <= 1'b1;
        bus_addr_reg <= s_axil_awaddr;
      end else if (bus_write) begin
        bus_addr_in_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        bus_data_in_reg <= 1'b1;
        bus_data_reg <= s_axil_wdata;
      end else if (bus_write) begin
        bus_data_in_reg <= 1'b0;
      end
      if (bus_write && (bus_offset == `ILL_PWB_REG_SUBMIT_HI)) begin
        submit_high_reg <= bus_data_reg[`ILL_ADDR_W-`ILL_PWB_AXIL_DATA_W-1:0];
      end
    end
  end

  // Model the queue by the interface's rules. A flush keeps the running job, and a job that
  // starts in the flush cycle counts as running.
  logic [`ILL_ADDR_W-1:0] jobs_expected[$];
  logic running_expected;
  logic job_start;
  logic running_next;
  int jobs_expected_count;
  logic [`ILL_ADDR_W-1:0] job_head_expected;

  assign job_start = m_job_valid && m_job_ready;
  assign running_next = job_start || (running_expected && !job_done);

  always_comb begin
    jobs_expected_count = jobs_expected.size();
    job_head_expected = (jobs_expected.size() != 0) ? jobs_expected[0] : '0;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      jobs_expected.delete();
      running_expected <= 1'b0;
    end else begin
      running_expected <= running_next;
      if (job_done && (jobs_expected.size() != 0)) begin
        void'(jobs_expected.pop_front());
      end
      if (bus_flush) begin
        while (jobs_expected.size() > int'(running_next)) begin
          void'(jobs_expected.pop_back());
        end
      end
      if (push) begin
        jobs_expected.push_back({submit_high_reg, bus_data_reg});
      end
    end
  end

  submit_answered :
  assert property (@(posedge aclk) disable iff (!aresetn) bus_submit == (push || refused))
  else $error("%m: submit write answered %0b, queued %0b, refused %0b", $sampled(bus_submit), $sampled(push),
              $sampled(refused));

  full_submit_refused :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (bus_submit && (queued_jobs == QUEUE_DEPTH)) |-> (refused && !push))
  else $error("%m: submit to a full queue not refused");

  queue_follows_model :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (queued_jobs == jobs_expected_count) && (job_running == running_expected))
  else $error("%m: %0d jobs queued and running %0b, expected %0d and %0b", $sampled(queued_jobs),
              $sampled(job_running), $sampled(jobs_expected_count), $sampled(running_expected));

  jobs_in_submit_order :
  assert property (@(posedge aclk) disable iff (!aresetn)
      job_start |-> ((jobs_expected_count != 0) && (m_job_addr == job_head_expected)))
  else $error("%m: job %h started, expected %h", $sampled(m_job_addr), $sampled(job_head_expected));

  // Completion records
  record_room_at_done :
  assert property (@(posedge aclk) disable iff (!aresetn) job_done |-> (records_held < COMP_DEPTH))
  else $error("%m: completion with %0d records held", $sampled(records_held));

  record_count_in_range :
  assert property (@(posedge aclk) disable iff (!aresetn) records_held <= COMP_DEPTH)
  else $error("%m: %0d completion records held", $sampled(records_held));

  // Model the record codes, and check the code that each COMP_STATUS read returns
  logic [`ILL_PWB_CODE_W-1:0] codes_expected[$];
  int records_expected;
  logic [`ILL_PWB_CODE_W-1:0] head_code_expected;
  logic status_read_reg;
  logic status_valid_reg;
  logic [`ILL_PWB_CODE_W-1:0] status_code_reg;

  always_comb begin
    records_expected = codes_expected.size();
    head_code_expected = (codes_expected.size() != 0) ? codes_expected[0] : '0;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      codes_expected.delete();
      status_read_reg <= 1'b0;
    end else begin
      if (bus_pop && (codes_expected.size() != 0)) begin
        void'(codes_expected.pop_front());
      end
      if (job_done) begin
        codes_expected.push_back(done_code);
      end
      if (s_axil_arvalid && s_axil_arready) begin
        status_read_reg <= ({s_axil_araddr[`ILL_PWB_AXIL_ADDR_W-1:2], 2'b00} == `ILL_PWB_REG_COMP_STATUS);
        status_valid_reg <= (codes_expected.size() != 0);
        status_code_reg <= head_code_expected;
      end
    end
  end

  records_follow_model :
  assert property (@(posedge aclk) disable iff (!aresetn) records_held == records_expected)
  else $error("%m: %0d completion records held, expected %0d", $sampled(records_held), $sampled(records_expected));

  records_in_completion_order :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_axil_rvalid && status_read_reg) |->
      ((s_axil_rdata[`ILL_PWB_COMP_CODE] == status_code_reg) && (s_axil_rdata[`ILL_PWB_COMP_VALID] == status_valid_reg)))
  else $error("%m: COMP_STATUS %h, expected code %0d held %0b", $sampled(s_axil_rdata), $sampled(status_code_reg),
              $sampled(status_valid_reg));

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
