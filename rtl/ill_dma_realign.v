// DMA byte realigner

`include "ill_axi_defs.vh"

module ill_dma_realign (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_stop,
    input wire error_held,
    input wire [`ILL_AXI_DATA_W-1:0] m_axi_rdata,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire s_burst_valid,
    output wire s_burst_ready,
    input wire [$clog2(`ILL_AXI_STRB_W)-1:0] s_burst_head,
    input wire [$clog2(`ILL_AXI_STRB_W)-1:0] s_burst_end,
    input wire s_burst_spill,
    input wire s_burst_first,
    input wire s_burst_last,
    output wire m_sample_valid,
    input wire m_sample_ready,
    output wire [`ILL_AXI_DATA_W-1:0] m_sample_data,
    output wire m_sample_last,
    output wire beat_pending
);

  // Widths
  localparam DATA_W = `ILL_AXI_DATA_W;
  localparam BYTES = `ILL_AXI_STRB_W;
  localparam OFFSET_W = $clog2(BYTES);
  localparam ENTRY_W = DATA_W + 1;
  localparam BUFFER_DEPTH = 8;
  localparam PTR_W = $clog2(BUFFER_DEPTH);
  localparam COUNT_W = $clog2(BUFFER_DEPTH + 1);

  // A captured beat can push two entries, and so can the beat accepted in the
  // cycle after ready was decided, because ready is registered.
  localparam PUSH_MAX = 2;
  localparam [COUNT_W+1:0] PUSH_RESERVE = PUSH_MAX[COUNT_W+1:0];
  localparam [COUNT_W+1:0] READY_LIMIT = BUFFER_DEPTH[COUNT_W+1:0] - PUSH_RESERVE;

  // Captured beat
  reg beat_valid_reg;
  reg beat_last_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg burst_start_reg;

  // Previous beat of the line, already rotated
  reg [DATA_W-1:0] held_reg;

  // Output buffer
  reg [ENTRY_W-1:0] buffer_reg[0:BUFFER_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg rready_reg;

  reg [DATA_W-1:0] rotated;
  reg [DATA_W-1:0] merged;
  reg [DATA_W-1:0] end_mask;
  reg [DATA_W-1:0] first_data;
  reg [DATA_W-1:0] second_data;
  reg [OFFSET_W-1:0] source_byte;
  integer byte_index;

  wire capture = m_axi_rvalid && rready_reg;
  wire pop = m_sample_valid && m_sample_ready;

  // Place of the beat in its line
  wire line_first = s_burst_first && burst_start_reg;
  wire line_last = s_burst_last && beat_last_reg;
  wire head_zero = (s_burst_head == {OFFSET_W{1'b0}});
  wire direct = head_zero || line_first;
  wire keep = beat_valid_reg && !error_held;

  // Up to two line beats per captured beat
  wire first_push = keep && (head_zero || !line_first || line_last);
  wire first_last = line_last && (direct || s_burst_spill);
  wire second_push = keep && !direct && line_last && !s_burst_spill;

  // Masks from the head and the line end
  wire [BYTES-1:0] held_bytes = {BYTES{1'b1}} >> s_burst_head;
  wire [BYTES-1:0] end_bytes = {BYTES{1'b1}} >> (~s_burst_end);

  // Rotate, merge with the held beat and clear bytes past the line end
  always @(*) begin
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
      source_byte = byte_index[OFFSET_W-1:0] + s_burst_head;
      rotated[8*byte_index+:8] = beat_data_reg[8*source_byte+:8];
    end
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
      merged[8*byte_index+:8] = held_bytes[byte_index] ? held_reg[8*byte_index+:8] : rotated[8*byte_index+:8];
      end_mask[8*byte_index+:8] = {8{end_bytes[byte_index]}};
    end
    first_data = direct ? rotated : merged;
    if (first_last) begin
      first_data = first_data & end_mask;
    end
    second_data = rotated & end_mask;
  end

  // Count the buffered line beats
  always @(*) begin
    count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, first_push} + {{(COUNT_W - 1) {1'b0}}, second_push} - {{(COUNT_W - 1) {1'b0}}, pop};
  end

  wire [COUNT_W+1:0] committed = {2'b00, count_next} + (capture ? PUSH_RESERVE : {(COUNT_W + 2) {1'b0}});

  // Capture the read beat
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      beat_valid_reg <= 1'b0;
      burst_start_reg <= 1'b1;
      rready_reg <= 1'b0;
    end else begin
      beat_valid_reg <= capture;
      if (beat_valid_reg) begin
        burst_start_reg <= beat_last_reg;
      end
      rready_reg <= error_stop || (committed <= READY_LIMIT);
    end
  end

  always @(posedge aclk) begin
    if (capture) begin
      beat_data_reg <= m_axi_rdata;
      beat_last_reg <= m_axi_rlast;
    end
    if (beat_valid_reg) begin
      held_reg <= rotated;
    end
  end

  // Write and read the output buffer
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + {{(PTR_W - 1) {1'b0}}, first_push} + {{(PTR_W - 1) {1'b0}}, second_push};
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
    end
  end

  always @(posedge aclk) begin
    if (first_push) begin
      buffer_reg[write_ptr_reg] <= {first_last, first_data};
    end
    if (second_push) begin
      buffer_reg[write_ptr_reg+1'b1] <= {1'b1, second_data};
    end
  end

  // Outputs
  assign m_axi_rready   = rready_reg && aresetn;
  assign s_burst_ready  = beat_valid_reg && beat_last_reg;
  assign m_sample_valid = (count_reg != {COUNT_W{1'b0}}) && aresetn;
  assign m_sample_data  = buffer_reg[read_ptr_reg][DATA_W-1:0];
  assign m_sample_last  = buffer_reg[read_ptr_reg][DATA_W];
  assign beat_pending   = beat_valid_reg;

  // The burst queue always holds the captured beat's burst, so its valid is
  // only checked by the assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_burst_valid = s_burst_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
