// Job queue

`include "ill_ste_defs.vh"

module ill_ste_queue (
    input wire aclk,
    input wire aresetn,
    input wire push,
    input wire [`ILL_JOB_W-1:0] push_data,
    input wire resume,
    input wire flush,
    output wire m_job_valid,
    input wire m_job_ready,
    output wire [`ILL_JOB_W-1:0] m_job_data,
    input wire job_done,
    input wire [1:0] job_done_outcome,
    output wire [`ILL_QUEUE_COUNT_W-1:0] count,
    output wire full,
    output wire running,
    output wire halted,
    output wire [`ILL_TAG_W-1:0] running_tag,
    output wire drained
);

  localparam DEPTH = `ILL_QUEUE_DEPTH;
  localparam INDEX_W = $clog2(DEPTH);
  localparam COUNT_W = `ILL_QUEUE_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg [`ILL_JOB_W-1:0] entry_reg[0:DEPTH-1];
  reg [INDEX_W-1:0] head_reg;
  reg [INDEX_W-1:0] head_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg running_reg;
  reg running_next;
  reg halted_reg;
  reg halted_next;

  wire [INDEX_W-1:0] tail = head_reg + count_reg[INDEX_W-1:0];
  wire start = m_job_valid && m_job_ready;
  wire aborted = job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED);

  // Track the queue and the running job
  always @(*) begin
    head_next = head_reg;
    count_next = count_reg;
    running_next = running_reg;
    halted_next = halted_reg;

    if (start) begin
      running_next = 1'b1;
    end
    if (job_done) begin
      head_next = head_reg + 1'b1;
      count_next = count_next - 1'b1;
      running_next = 1'b0;
    end
    if (push) begin
      count_next = count_next + 1'b1;
    end

    // Keep only the running job on a flush, the one started this cycle included.
    // A job that is offered but not yet taken is withdrawn.
    if (flush) begin
      count_next = running_next ? COUNT_ONE : {COUNT_W{1'b0}};
    end

    // An abort in the same cycle as a resume leaves the queue halted.
    if (resume) begin
      halted_next = 1'b0;
    end
    if (aborted) begin
      halted_next = 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      head_reg <= {INDEX_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      running_reg <= 1'b0;
      halted_reg <= 1'b0;
    end else begin
      head_reg <= head_next;
      count_reg <= count_next;
      running_reg <= running_next;
      halted_reg <= halted_next;
    end
  end

  // Store the accepted job
  always @(posedge aclk) begin
    if (push) begin
      entry_reg[tail] <= push_data;
    end
  end

  assign m_job_valid = aresetn && (count_reg != {COUNT_W{1'b0}}) && !running_reg && !halted_reg;
  assign m_job_data = entry_reg[head_reg];
  assign count = count_reg;
  assign full = (count_reg == COUNT_FULL);
  assign running = running_reg;
  assign halted = halted_reg;
  assign running_tag = m_job_data[`ILL_JOB_TAG];
  assign drained = job_done && (count_next == {COUNT_W{1'b0}});

endmodule
