// Job queue checker

`include "ill_ste_defs.vh"

module ill_ste_queue_checker #(
    parameter int DEPTH = `ILL_QUEUE_DEPTH
) (
    input logic aclk,
    input logic aresetn,
    input logic push,
    input logic [`ILL_JOB_W-1:0] push_data,
    input logic resume,
    input logic flush,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`ILL_JOB_W-1:0] m_job_data,
    input logic job_done,
    input logic [1:0] job_done_outcome,
    input logic [`ILL_QUEUE_COUNT_W-1:0] count,
    input logic full,
    input logic running,
    input logic halted,
    input logic [$clog2(DEPTH)-1:0] head,
    input logic [`ILL_JOB_W-1:0] entry[DEPTH]
);

  logic start;
  logic aborted;
  logic running_next;
  logic model_running;
  logic model_halted;

  assign start = m_job_valid && m_job_ready;
  assign aborted = job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED);
  assign running_next = start || (model_running && !job_done);

  // Scoreboard of the queued jobs, the running one first
  logic [`ILL_JOB_W-1:0] model[$];
  logic [`ILL_JOB_W-1:0] model_head;
  int model_jobs;
  logic jobs_in_slots;

  always_comb begin
    model_jobs = model.size();
    model_head = (model_jobs == 0) ? '0 : model[0];
    jobs_in_slots = 1'b1;
    for (int index = 0; index < model_jobs; index++) begin
      if (entry[(int'(head) + index) % DEPTH] !== model[index]) begin
        jobs_in_slots = 1'b0;
      end
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      model.delete();
      model_running <= 1'b0;
      model_halted  <= 1'b0;
    end else begin
      if (job_done && (model.size() != 0)) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(push_data);
      end
      if (flush) begin
        while (model.size() > int'(running_next)) begin
          void'(model.pop_back());
        end
      end
      model_running <= running_next;
      if (aborted) begin
        model_halted <= 1'b1;
      end else if (resume) begin
        model_halted <= 1'b0;
      end
    end
  end

  // Count the cycles a waiting job sits in front of an idle engine and a running queue
  localparam int START_BOUND = 1;

  logic waiting;
  int   idle_wait;

  assign waiting = (int'(count) > int'(running)) && !halted && m_job_ready;

  always_ff @(posedge aclk) begin
    if (!aresetn || !waiting || start) begin
      idle_wait <= 0;
    end else begin
      idle_wait <= idle_wait + 1;
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Bookkeeping
  count_matches :
  assert property ((int'(count) == model_jobs) && (running == model_running))
  else $error("%m: count %0d running %0b, expected %0d and %0b", $sampled(count), $sampled(running),
              $sampled(model_jobs), $sampled(model_running));

  count_bounded :
  assert property ((int'(count) <= DEPTH) && (!running || (count != '0)) && (full == (int'(count) == DEPTH)))
  else $error("%m: count %0d with running %0b", $sampled(count), $sampled(running));

  halt_matches :
  assert property (halted == model_halted)
  else $error("%m: halted %0b, expected %0b", $sampled(halted), $sampled(model_halted));

  jobs_in_slots_held :
  assert property (jobs_in_slots)
  else $error("%m: a queued job is not held in its slot");

  // Start order
  offer_rules :
  assert property (m_job_valid |-> (!running && !halted && (count != '0)))
  else $error("%m: job offered while running, halted or empty");

  order_kept :
  assert property (start |-> (m_job_data === model_head))
  else $error("%m: started a job out of submit order");

  runs_once :
  assert property (start |-> !model_running)
  else $error("%m: the running job started again");

  offered_at_head :
  assert property (((model_jobs != 0) && !model_running && !halted) |-> m_job_valid)
  else $error("%m: the oldest job is not offered");

  // Progress
  start_within_bound :
  assert property (idle_wait <= START_BOUND)
  else $error("%m: a queued job waited %0d cycles on an idle engine", $sampled(idle_wait));

  idle_engine_not_running :
  assert property ((m_job_ready && running) |-> job_done)
  else $error("%m: engine idle while the queue holds a running job");

  // Inputs from the register block and the sequencer
  push_into_space :
  assert property (push |-> (!full && !flush))
  else $error("%m: push into a full queue or in a flush cycle");

  done_after_start :
  assert property (job_done |-> (running && ((job_done_outcome == `ILL_OUTCOME_DONE) || aborted)))
  else $error("%m: job_done with outcome %0d while running %0b", $sampled(job_done_outcome), $sampled(running));

endmodule
