// Correlation group output buffer

`include "ill_ste_defs.vh"

module ill_ste_corr_outbuf #(
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire group_end,
    input wire group_end_coming,
    input wire [LANES*`ILL_ACC_W-1:0] group_corr,
    input wire [LANES*`ILL_ACC_W-1:0] group_energy,
    input wire [`ILL_ACC_W-1:0] group_kernel_energy,
    input wire [`ILL_GH_W-1:0] group_header,
    input wire [`ILL_KS_W-1:0] group_kernel,
    output wire m_group_valid,
    input wire m_group_ready,
    output wire [`ILL_GH_W-1:0] m_group_header,
    output wire [`ILL_KS_W-1:0] m_group_kernel,
    output wire [LANES*`ILL_ACC_W-1:0] m_group_corr,
    output wire [LANES*`ILL_ACC_W-1:0] m_group_energy,
    output wire [`ILL_ACC_W-1:0] m_group_kernel_energy,
    output wire stall_next
);

  localparam ACC_W = `ILL_ACC_W;
  localparam LANES_W = LANES * ACC_W;
  localparam DEPTH = 2;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;
  localparam CORR_LSB = 0;
  localparam ENERGY_LSB = CORR_LSB + LANES_W;
  localparam KERNEL_ENERGY_LSB = ENERGY_LSB + LANES_W;
  localparam HEADER_LSB = KERNEL_ENERGY_LSB + ACC_W;
  localparam KERNEL_LSB = HEADER_LSB + `ILL_GH_W;
  localparam ENTRY_W = KERNEL_LSB + `ILL_KS_W;

  // Register the stall locally
  (* keep *) reg stall_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  // Group entries
  wire push = group_end && !stall_reg;
  // The stall keeps a slot free for every push, so ready is only checked
  // by the assertions.
  // verilator lint_off UNUSEDSIGNAL
  wire push_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [ENTRY_W-1:0] push_entry = {
    group_kernel, group_header, group_kernel_energy, group_energy, group_corr
  };
  wire [ENTRY_W-1:0] head_entry;
  wire [COUNT_W-1:0] fill;

  ill_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_groups (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data(push_entry),
      .m_valid(m_group_valid),
      .m_ready(m_group_ready),
      .m_data(head_entry),
      .count(fill)
  );

  // Stall the whole array in the next cycle when a group will end into a
  // full buffer. Only the accumulate stage can end a group, so the groups
  // further up the pipeline stay frozen in place and need no room.
  wire pop = m_group_valid && m_group_ready;
  wire [COUNT_W-1:0] fill_next = fill + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
  wire end_next = stall_reg ? group_end : group_end_coming;

  assign stall_next = !job_flush && (fill_next == COUNT_FULL) && end_next;

  assign m_group_corr = head_entry[CORR_LSB+:LANES_W];
  assign m_group_energy = head_entry[ENERGY_LSB+:LANES_W];
  assign m_group_kernel_energy = head_entry[KERNEL_ENERGY_LSB+:ACC_W];
  assign m_group_header = head_entry[HEADER_LSB+:`ILL_GH_W];
  assign m_group_kernel = head_entry[KERNEL_LSB+:`ILL_KS_W];

endmodule
