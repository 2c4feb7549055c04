// Job queue and completion record proof harness

`include "ill_pwb_defs.vh"

module ill_pwb_queue_formal (
    input logic aclk,
    input logic aresetn,
    input logic [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    input logic [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [`ILL_PWB_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    input logic s_axil_rready,
    input logic m_job_ready,
    input logic job_done,
    input logic [`ILL_PWB_TAG_W-1:0] done_tag,
    input logic [`ILL_PWB_DONE_STATUS_W-1:0] done_status,
    input logic [`ILL_PWB_SATURATED_W-1:0] done_saturated,
    input logic [`ILL_ADDR_W-1:0] done_err_addr,
    input logic checking,
    input logic plan_valid,
    input logic [`ILL_PWB_ROWS_W-1:0] plan_rows,
    input logic [`ILL_PWB_BANDS_W-1:0] plan_bands,
    input logic count_fill,
    input logic count_start,
    input logic count_busy,
    input logic count_stall,
    input logic pick_job,
    input logic pick_record
);

  localparam int DEPTH = `ILL_PWB_QUEUE_DEPTH;
  localparam int RECORDS = `ILL_PWB_COMP_DEPTH;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int RECORD_INDEX_W = $clog2(RECORDS);
  localparam int COUNT_W = `ILL_PWB_QUEUE_COUNT_W;
  localparam int RECORD_COUNT_W = `ILL_PWB_COMP_COUNT_W;
  localparam int ALIGN_W = `ILL_PWB_DESC_ALIGN_BITS;
  localparam int ENTRY_W = `ILL_ADDR_W - ALIGN_W;
  localparam int RECORD_W = `ILL_PWB_TAG_W + `ILL_PWB_DONE_STATUS_W + `ILL_PWB_SATURATED_W + 2 * `ILL_PWB_COUNTER_W;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic irq;
  logic m_job_valid;
  logic [`ILL_ADDR_W-1:0] m_job_addr;

  ill_pwb_regs u_regs (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_addr(m_job_addr),
      .job_done(job_done),
      .done_tag(done_tag),
      .done_status(done_status),
      .done_saturated(done_saturated),
      .done_err_addr(done_err_addr),
      .checking(checking),
      .plan_valid(plan_valid),
      .plan_rows(plan_rows),
      .plan_bands(plan_bands),
      .count_fill(count_fill),
      .count_start(count_start),
      .count_busy(count_busy),
      .count_stall(count_stall)
  );

  // Decoded register writes
  logic submit;
  logic push;
  logic refused;
  logic flush;
  logic resume;
  logic pop;
  logic full;
  logic start;
  logic aborted;
  logic [ENTRY_W-1:0] push_entry;

  assign submit = u_regs.write_submit;
  assign push = u_regs.push;
  assign refused = u_regs.refused;
  assign flush = u_regs.flush;
  assign resume = u_regs.resume;
  assign pop = u_regs.pop;
  assign full = u_regs.queue_full;
  assign start = m_job_valid && m_job_ready;
  assign aborted = job_done && (done_status[`ILL_PWB_COMP_CODE] == `ILL_PWB_CODE_ABORTED);
  assign push_entry = u_regs.submit_addr[`ILL_ADDR_W-1:ALIGN_W];

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  // The record FIFO's ready comes one cycle after reset
  logic settled;

  always_ff @(posedge aclk) settled <= aresetn;

  // Follow the queue by the interface's rules
  logic [COUNT_W-1:0] jobs;
  logic [COUNT_W-1:0] jobs_kept;
  logic model_running;
  logic running_next;
  logic model_halted;

  assign running_next = start || (model_running && !job_done);

  always_comb begin
    jobs_kept = jobs - COUNT_W'(job_done);
    if (flush) begin
      jobs_kept = COUNT_W'(running_next);
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      jobs <= '0;
      model_running <= 1'b0;
      model_halted <= 1'b0;
    end else begin
      jobs <= jobs_kept + COUNT_W'(push);
      model_running <= running_next;
      if (aborted) begin
        model_halted <= 1'b1;
      end else if (resume) begin
        model_halted <= 1'b0;
      end
    end
  end

  // The sequencer is idle, and so ready, whenever no job runs, and it completes only a job that
  // runs. The queue also keeps an offered job that was not taken across a flush, which this rules
  // out as the sequencer does.
  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (model_running || m_job_ready);
      assume (!job_done || model_running);
    end
  end

  // Pick the watched job's address and the watched record's tag. A register that only holds
  // its value and has no initial value is a constant of the solver's choice, because read_slang
  // drops the anyconst attribute.
  logic [ENTRY_W-1:0] watch_entry;
  logic [`ILL_PWB_TAG_W-1:0] watch_tag;

  always_ff @(posedge aclk) begin
    watch_entry <= watch_entry;
    watch_tag <= watch_tag;
  end

  // Watch one submitted job from its submit to its completion or flush
  logic watch_valid;
  logic watch_started;
  logic watch_waited;
  logic [COUNT_W-1:0] watch_ahead;
  logic [COUNT_W-1:0] ahead_after_done;
  logic watch_at_head;

  assign watch_at_head = watch_valid && (watch_ahead == '0);
  assign ahead_after_done = watch_ahead - COUNT_W'(job_done && (watch_ahead != '0));

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      watch_valid <= 1'b0;
      watch_started <= 1'b0;
      watch_waited <= 1'b0;
      watch_ahead <= '0;
    end else if (watch_valid) begin
      watch_ahead <= ahead_after_done;
      if (job_done && watch_at_head) begin
        watch_valid <= 1'b0;
      end else if (flush && !((ahead_after_done == '0) && running_next)) begin
        watch_valid <= 1'b0;
      end
      if (start && watch_at_head) begin
        watch_started <= 1'b1;
      end
    end else if (push && pick_job && (push_entry == watch_entry)) begin
      watch_valid <= 1'b1;
      watch_started <= 1'b0;
      watch_ahead <= jobs_kept;
      watch_waited <= (jobs_kept > COUNT_W'(1));
    end
  end

  logic [INDEX_W-1:0] watch_slot;

  assign watch_slot = u_regs.u_queue.head_reg + watch_ahead[INDEX_W-1:0];

  // Watch one completion record from its completion to its pop
  logic [RECORD_W-1:0] record_in;
  logic [RECORD_COUNT_W-1:0] records;
  logic [RECORD_COUNT_W-1:0] records_kept;
  logic record_pop;
  logic record_watch_valid;
  logic [RECORD_W-1:0] record_watch_data;
  logic [RECORD_COUNT_W-1:0] record_watch_ahead;
  logic record_watch_at_head;
  logic record_watch_waited;

  assign record_in = u_regs.u_records.s_data;
  assign record_pop = pop && (records != '0);
  assign records_kept = records - RECORD_COUNT_W'(record_pop);
  assign record_watch_at_head = record_watch_valid && (record_watch_ahead == '0);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      records <= '0;
      record_watch_valid <= 1'b0;
      record_watch_ahead <= '0;
      record_watch_waited <= 1'b0;
    end else begin
      records <= records_kept + RECORD_COUNT_W'(job_done);
      if (record_watch_valid) begin
        if (record_pop) begin
          record_watch_valid <= !record_watch_at_head;
          record_watch_ahead <= record_watch_ahead - RECORD_COUNT_W'(!record_watch_at_head);
        end
      end else if (job_done && pick_record && (done_tag == watch_tag)) begin
        record_watch_valid <= 1'b1;
        record_watch_data <= record_in;
        record_watch_ahead <= records_kept;
        record_watch_waited <= (records_kept != '0);
      end
    end
  end

  logic [RECORD_INDEX_W-1:0] record_watch_slot;

  assign record_watch_slot = u_regs.u_records.g_flops.read_ptr_reg + record_watch_ahead[RECORD_INDEX_W-1:0];

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      // Queue
      jobs_match : assert ((u_regs.queue_count == jobs) && (u_regs.job_running == model_running));
      jobs_bounded : assert ((int'(jobs) <= DEPTH) && (!model_running || (jobs != '0)));
      halt_matches : assert (u_regs.queue_halted == model_halted);
      offer_rules : assert (!m_job_valid || (!model_running && !model_halted && (jobs != '0) && (int'(records) < RECORDS)));
      full_submit_refused : assert (!(submit && full) || (refused && !push));
      submit_queued_when_room : assert (!(submit && !full) || (push != refused));
      order_kept : assert (!(start && watch_at_head) || (m_job_addr == {watch_entry, ALIGN_W'(0)}));
      runs_once : assert (!(start && watch_at_head) || !watch_started);
      offered_at_head : assert (!(watch_at_head && !watch_started && !model_halted && (int'(records) < RECORDS)) || m_job_valid);
      watch_inside : assert (!watch_valid || (watch_ahead < jobs));
      started_at_head : assert (!(watch_valid && watch_started) || (watch_at_head && model_running));
      running_head_is_watched : assert (!(watch_at_head && model_running) || watch_started);
      watched_job_held : assert (!watch_valid || (u_regs.u_queue.entry_reg[watch_slot] == watch_entry));

      // Completion records
      records_match : assert (u_regs.record_count == records);
      records_bounded : assert (int'(records) <= RECORDS);
      running_has_room : assert (!model_running || (int'(records) < RECORDS));
      record_room_at_done : assert (!job_done || u_regs.record_room);
      record_head_valid : assert (u_regs.record_valid == (records != '0));
      record_order_kept : assert (!(record_pop && record_watch_at_head) || (u_regs.record_data == record_watch_data));
      record_watch_inside : assert (!record_watch_valid || (record_watch_ahead < records));
      record_pointers : assert (u_regs.u_records.g_flops.write_ptr_reg == u_regs.u_records.g_flops.read_ptr_reg + records[RECORD_INDEX_W-1:0]);
      record_room_matches : assert (!settled || (u_regs.record_room == (int'(records) != RECORDS)));
      watched_record_held : assert (!record_watch_valid || (u_regs.u_records.g_flops.mem_reg[record_watch_slot] == record_watch_data));
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      refused_when_full : cover (submit && full && watch_valid && (int'(watch_ahead) == DEPTH - 1));
      watched_started_after_wait : cover (start && watch_at_head && watch_waited);
      flush_keeps_running : cover (flush && model_running && !job_done && watch_valid && watch_started && (jobs > COUNT_W'(2)));
      flush_keeps_starting : cover (flush && start && watch_at_head && (jobs > COUNT_W'(2)));
      flush_drops_watched : cover (flush && watch_valid && !watch_at_head);
      record_popped_after_wait : cover (record_pop && record_watch_at_head && record_watch_waited);
      records_full : cover (int'(records) == RECORDS);
      pop_with_completion : cover (record_pop && job_done && (records != '0));
    end
  end

endmodule
