// Beamformer DMA pixel packer

`include "ill_pwb_defs.vh"

module ill_pwb_dma_pack (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_held,
    input wire s_seg_valid,
    output wire s_seg_ready,
    input wire [$clog2(`ILL_PWB_DMA_BEAT_PIXELS)-1:0] s_seg_slot,
    input wire [`ILL_PWB_ROWS_W-1:0] s_seg_rows,
    input wire s_pix_valid,
    output wire s_pix_ready,
    input wire [`ILL_PWB_OUT_W-1:0] s_pix_data,
    output wire m_beat_valid,
    input wire m_beat_ready,
    output wire [`ILL_AXI_DATA_W-1:0] m_beat_data,
    output wire [`ILL_AXI_STRB_W-1:0] m_beat_strb
);

  // Widths
  localparam PIXELS = `ILL_PWB_DMA_BEAT_PIXELS;
  localparam SLOT_W = $clog2(PIXELS);
  localparam PIXEL_W = `ILL_PWB_OUT_W;
  localparam PIXEL_BYTES = PIXEL_W / 8;
  localparam ROWS_W = `ILL_PWB_ROWS_W;
  localparam DATA_W = `ILL_AXI_DATA_W;
  localparam STRB_W = `ILL_AXI_STRB_W;
  localparam SEG_W = SLOT_W + ROWS_W;
  localparam SEG_DEPTH = 2;
  localparam SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam BEAT_DEPTH = `ILL_PWB_DMA_LANE_BEATS;
  localparam BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam LAST_SLOT_VALUE = PIXELS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[SLOT_W-1:0];
  localparam [ROWS_W-1:0] ONE_ROW = 1;

  // Segment being packed
  reg active_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [ROWS_W-1:0] rows_left_reg;

  // Beat being assembled
  reg [DATA_W-1:0] data_reg;
  reg [PIXELS-1:0] used_reg;

  reg [DATA_W-1:0] data_next;
  reg [PIXELS-1:0] used_next;
  reg [STRB_W-1:0] strb_next;
  integer pixel;

  wire queue_valid;
  wire [SEG_W-1:0] queue_data;
  wire [SEG_COUNT_W-1:0] queue_count;
  wire beat_ready;
  wire [BEAT_COUNT_W-1:0] beat_count;

  // Accept a pixel while its segment is known and a beat can be stored
  wire pix_ready = active_reg && beat_ready && !error_held;
  wire pix_take = s_pix_valid && pix_ready;
  wire segment_end = (rows_left_reg == ONE_ROW);
  wire beat_end = pix_take && ((slot_reg == LAST_SLOT) || segment_end);
  wire load = queue_valid && (!active_reg || (pix_take && segment_end));

  // Merge the pixel into its slot
  always @(*) begin
    data_next = data_reg;
    data_next[PIXEL_W*slot_reg+:PIXEL_W] = s_pix_data;
    used_next = used_reg;
    used_next[slot_reg] = 1'b1;
    for (pixel = 0; pixel < PIXELS; pixel = pixel + 1) begin
      strb_next[PIXEL_BYTES*pixel+:PIXEL_BYTES] = {PIXEL_BYTES{used_next[pixel]}};
    end
  end

  // Walk the segment
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
    end else if (pix_take && segment_end) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (load) begin
      slot_reg <= queue_data[SEG_W-1:ROWS_W];
      rows_left_reg <= queue_data[ROWS_W-1:0];
    end else if (pix_take) begin
      slot_reg <= slot_reg + 1'b1;
      rows_left_reg <= rows_left_reg - 1'b1;
    end
  end

  // Assemble the beat
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      used_reg <= {PIXELS{1'b0}};
    end else if (beat_end) begin
      used_reg <= {PIXELS{1'b0}};
    end else if (pix_take) begin
      used_reg <= used_next;
    end
  end

  always @(posedge aclk) begin
    if (pix_take) begin
      data_reg <= data_next;
    end
  end

  // Segments waiting for their pixels
  ill_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(SEG_DEPTH)
  ) u_seg_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(s_seg_valid),
      .s_ready(s_seg_ready),
      .s_data({s_seg_slot, s_seg_rows}),
      .m_valid(queue_valid),
      .m_ready(load),
      .m_data(queue_data),
      .count(queue_count)
  );

  // Beats waiting for the write channel
  ill_fifo #(
      .WIDTH(STRB_W + DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(beat_end),
      .s_ready(beat_ready),
      .s_data({strb_next, data_next}),
      .m_valid(m_beat_valid),
      .m_ready(m_beat_ready),
      .m_data({m_beat_strb, m_beat_data}),
      .count(beat_count)
  );

  // Outputs
  assign s_pix_ready = pix_ready && aresetn;

  // The queues' valids and readies carry all the flow control.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SEG_COUNT_W-1:0] unused_queue_count = queue_count;
  wire [BEAT_COUNT_W-1:0] unused_beat_count = beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
