// Beamformer job queue

`include "ill_pwb_defs.vh"

module ill_pwb_queue (
    input wire aclk,
    input wire aresetn,
    input wire push,
    // Descriptors are 16-byte aligned, so the low address bits are not stored.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_ADDR_W-1:0] push_addr,
    // verilator lint_on UNUSEDSIGNAL
    input wire flush,
    input wire resume,
    input wire job_done,
    input wire abort,
    input wire record_room,
    output wire m_job_valid,
    input wire m_job_ready,
    output wire [`ILL_ADDR_W-1:0] m_job_addr,
    output wire [`ILL_PWB_QUEUE_COUNT_W-1:0] count,
    output wire full,
    output wire empty_next,
    output wire running,
    output wire halted
);

  localparam DEPTH = `ILL_PWB_QUEUE_DEPTH;
  localparam INDEX_W = $clog2(DEPTH);
  localparam COUNT_W = `ILL_PWB_QUEUE_COUNT_W;
  localparam ALIGN_W = `ILL_PWB_DESC_ALIGN_BITS;
  localparam ENTRY_W = `ILL_ADDR_W - ALIGN_W;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_EMPTY = {COUNT_W{1'b0}};

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [INDEX_W-1:0] head_reg;
  reg [INDEX_W-1:0] head_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] count_kept;
  reg [INDEX_W-1:0] push_index;
  reg running_reg;
  reg running_next;
  reg halted_reg;
  reg halted_next;

  wire offered = (count_reg != COUNT_EMPTY) && !running_reg && !halted_reg && record_room;
  wire job_start = aresetn && offered && m_job_ready;
  wire keep_head = (running_reg && !job_done) || offered;

  always @(*) begin
    // Retire the completed job
    head_next = head_reg + {{(INDEX_W - 1) {1'b0}}, job_done};
    count_kept = count_reg - {{(COUNT_W - 1) {1'b0}}, job_done};
    running_next = (running_reg && !job_done) || job_start;

    // Drop the waiting jobs. The running job stays, and so does an offered one,
    // because its valid must hold until the sequencer takes it.
    if (flush) begin
      count_kept = {{(COUNT_W - 1) {1'b0}}, keep_head};
    end

    // Append a submit behind the kept jobs
    push_index  = head_next + count_kept[INDEX_W-1:0];
    count_next  = count_kept + {{(COUNT_W - 1) {1'b0}}, push};

    // Halt on an abort, which wins over a resume
    halted_next = (halted_reg && !resume) || abort;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      head_reg <= {INDEX_W{1'b0}};
      count_reg <= COUNT_EMPTY;
      running_reg <= 1'b0;
      halted_reg <= 1'b0;
    end else begin
      head_reg <= head_next;
      count_reg <= count_next;
      running_reg <= running_next;
      halted_reg <= halted_next;
    end
  end

  // Store the submitted address
  always @(posedge aclk) begin
    if (push) begin
      entry_reg[push_index] <= push_addr[`ILL_ADDR_W-1:ALIGN_W];
    end
  end

  assign m_job_valid = aresetn && offered;
  assign m_job_addr = {entry_reg[head_reg], {ALIGN_W{1'b0}}};
  assign count = count_reg;
  assign full = (count_reg == COUNT_FULL);
  assign empty_next = (count_next == COUNT_EMPTY);
  assign running = running_reg;
  assign halted = halted_reg;

endmodule
