// Job queue proof harness

`include "ill_ste_defs.vh"

module ill_ste_queue_formal (
    input logic aclk,
    input logic aresetn,
    input logic push,
    input logic [`ILL_JOB_W-1:0] push_data,
    input logic resume,
    input logic flush,
    input logic m_job_ready,
    input logic job_done,
    input logic [1:0] job_done_outcome,
    input logic pick
);

  localparam int DEPTH = `ILL_QUEUE_DEPTH;
  localparam int COUNT_W = `ILL_QUEUE_COUNT_W;

  logic m_job_valid;
  logic [`ILL_JOB_W-1:0] m_job_data;
  logic [COUNT_W-1:0] count;
  logic full;
  logic running;
  logic halted;
  logic [`ILL_TAG_W-1:0] running_tag;
  logic drained;

  ill_ste_queue u_queue (
      .aclk(aclk),
      .aresetn(aresetn),
      .push(push),
      .push_data(push_data),
      .resume(resume),
      .flush(flush),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_data(m_job_data),
      .job_done(job_done),
      .job_done_outcome(job_done_outcome),
      .count(count),
      .full(full),
      .running(running),
      .halted(halted),
      .running_tag(running_tag),
      .drained(drained)
  );

  logic start;
  logic aborted;
  logic running_next;
  logic [COUNT_W-1:0] words_kept;

  assign start = m_job_valid && m_job_ready;
  assign aborted = job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED);

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  // The register block queues only into free space and never in a flush cycle, and the sequencer
  // reports one completion per started job
  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!push || !full);
      assume (!(push && flush));
      assume (!job_done || running);
      assume (!job_done || (job_done_outcome == `ILL_OUTCOME_DONE) || (job_done_outcome == `ILL_OUTCOME_ABORTED));
    end
  end

  // Model the queue and follow one chosen job from its push to its completion
  logic [COUNT_W-1:0] words;
  logic model_running;
  logic model_halted;
  logic watch_valid;
  logic watch_started;
  logic [`ILL_JOB_W-1:0] watch_data;
  logic [COUNT_W-1:0] watch_ahead;
  logic [COUNT_W-1:0] ahead_after_done;
  logic watch_waited;

  assign running_next = start || (model_running && !job_done);
  assign words_kept = words - COUNT_W'(job_done);
  assign ahead_after_done = watch_ahead - COUNT_W'(job_done && (watch_ahead != '0));

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      words <= '0;
      model_running <= 1'b0;
      model_halted <= 1'b0;
      watch_valid <= 1'b0;
    end else begin
      model_running <= running_next;
      if (flush) begin
        words <= COUNT_W'(running_next);
      end else begin
        words <= words_kept + COUNT_W'(push);
      end
      if (aborted) begin
        model_halted <= 1'b1;
      end else if (resume) begin
        model_halted <= 1'b0;
      end

      if (watch_valid) begin
        if (job_done && (watch_ahead == '0)) begin
          watch_valid <= 1'b0;
        end else if (flush && !((ahead_after_done == '0) && running_next)) begin
          watch_valid <= 1'b0;
        end
        watch_ahead <= ahead_after_done;
        if (start && (watch_ahead == '0)) begin
          watch_started <= 1'b1;
        end
      end else if (push && pick) begin
        watch_valid <= 1'b1;
        watch_started <= 1'b0;
        watch_data <= push_data;
        watch_ahead <= words_kept;
        watch_waited <= (words_kept > COUNT_W'(1));
      end
    end
  end

  // The entry slots behind the head hold the queued jobs in order
  logic [$clog2(DEPTH)-1:0] watch_slot;

  assign watch_slot = u_queue.head_reg + watch_ahead[$clog2(DEPTH)-1:0];

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      count_matches : assert ((count == words) && (running == model_running));
      count_bounded : assert ((int'(count) <= DEPTH) && (!running || (count != '0)));
      halt_matches : assert (halted == model_halted);
      offer_rules : assert (!m_job_valid || (!running && !halted && (count != '0)));
      order_kept : assert (!(start && watch_valid && (watch_ahead == '0)) || (m_job_data == watch_data));
      runs_once : assert (!(start && watch_valid && (watch_ahead == '0)) || !watch_started);
      offered_at_head : assert (!(watch_valid && (watch_ahead == '0) && !watch_started && !halted) || m_job_valid);
      watch_inside : assert (!watch_valid || (watch_ahead < words));
      started_at_head : assert (!(watch_valid && watch_started) || ((watch_ahead == '0) && running));
      head_running_is_watched : assert (!(watch_valid && (watch_ahead == '0) && running) || watch_started);
      jobs_in_slots_held : assert (!watch_valid || (u_queue.entry_reg[watch_slot] == watch_data));
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      queue_full : cover (full && watch_valid && (int'(watch_ahead) == DEPTH - 1));
      watched_started_after_wait : cover (start && watch_valid && (watch_ahead == '0) && watch_waited);
      flush_keeps_running : cover (flush && running && (count > 4'd2));
      resume_after_abort : cover (resume && halted && (count > 4'd1));
    end
  end

endmodule
