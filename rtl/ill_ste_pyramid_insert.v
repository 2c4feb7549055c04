// Pyramid filter zero insertion

`include "ill_ste_defs.vh"

module ill_ste_pyramid_insert #(
    parameter ZEROS_W  = 10,
    parameter MEMORY_W = 14
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire start,
    input wire [`ILL_LINES_W-1:0] start_lines,
    input wire [ZEROS_W-1:0] start_zeros_before,
    input wire [MEMORY_W-1:0] start_memory_samples,
    input wire [ZEROS_W-1:0] start_zeros_after,
    input wire start_gap,
    output wire busy,
    input wire s_chunk_valid,
    output wire s_chunk_ready,
    input wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] s_chunk_data,
    output wire chunk_line_done,
    output wire m_valid,
    output wire m_last,
    output wire m_fill_last,
    output wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] m_data
);

  // Widths
  localparam LINES_W = `ILL_LINES_W;
  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam LANES = `ILL_BEAT_SAMPLES;
  localparam VECTOR_W = LANES * SAMPLE_W;
  localparam LANE_BITS = $clog2(LANES);
  localparam LENGTH_W = MEMORY_W + 1;
  localparam INDEX_W = LENGTH_W - LANE_BITS;
  localparam HEAD_INDEX_W = ZEROS_W - LANE_BITS;

  // Line geometry, in vectors of eight samples
  reg [HEAD_INDEX_W-1:0] head_index_reg;
  reg [LANE_BITS-1:0] head_lane_reg;
  reg [INDEX_W-1:0] end_index_reg;
  reg [LANE_BITS-1:0] end_lane_reg;
  reg [INDEX_W-1:0] chunks_reg;
  reg [INDEX_W-1:0] final_chunk_reg;
  reg [INDEX_W-1:0] final_vector_reg;
  reg gap_enable_reg;

  // Progress
  reg running_reg;
  reg gap_reg;
  reg [LINES_W-1:0] lines_left_reg;
  reg [INDEX_W-1:0] vector_reg;
  reg [INDEX_W-1:0] chunk_reg;
  reg [VECTOR_W-1:0] previous_reg;

  // Output vector
  reg m_valid_reg;
  reg m_last_reg;
  reg m_fill_last_reg;
  reg [VECTOR_W-1:0] m_data_reg;

  wire [LENGTH_W-1:0] memory_end = {{(LENGTH_W - ZEROS_W) {1'b0}}, start_zeros_before}
      + {{(LENGTH_W - MEMORY_W) {1'b0}}, start_memory_samples};
  wire [LENGTH_W-1:0] line_length = memory_end + {{(LENGTH_W - ZEROS_W) {1'b0}}, start_zeros_after};

  // Only the vector index of these sums is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LENGTH_W-1:0] final_sample = line_length - 1'b1;
  wire [LENGTH_W-1:0] memory_rounded = {1'b0, start_memory_samples} + (LANES - 1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] start_chunks = memory_rounded[LENGTH_W-1:LANE_BITS];

  wire [INDEX_W-1:0] head_index = {{(INDEX_W - HEAD_INDEX_W) {1'b0}}, head_index_reg};
  wire before_head = (vector_reg < head_index);
  wire at_head = (vector_reg == head_index);
  wire before_end = (vector_reg < end_index_reg);
  wire at_end = (vector_reg == end_index_reg);
  wire needs_chunk = !before_head && (chunk_reg != chunks_reg);
  wire active = running_reg && !gap_reg;
  wire advance = active && (!needs_chunk || s_chunk_valid);
  wire pop = advance && needs_chunk;
  wire line_end = advance && (vector_reg == final_vector_reg);
  wire fill_end = line_end && (lines_left_reg == {{(LINES_W - 1) {1'b0}}, 1'b1});

  // Load the line geometry
  always @(posedge clk) begin
    if (start) begin
      head_index_reg <= start_zeros_before[ZEROS_W-1:LANE_BITS];
      head_lane_reg <= start_zeros_before[LANE_BITS-1:0];
      end_index_reg <= memory_end[LENGTH_W-1:LANE_BITS];
      end_lane_reg <= memory_end[LANE_BITS-1:0];
      chunks_reg <= start_chunks;
      final_chunk_reg <= start_chunks - 1'b1;
      final_vector_reg <= final_sample[LENGTH_W-1:LANE_BITS];
      gap_enable_reg <= start_gap;
    end
  end

  // Step through vectors, lines and the gap after a decimated line
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      running_reg <= 1'b0;
      gap_reg <= 1'b0;
      lines_left_reg <= {LINES_W{1'b0}};
      vector_reg <= {INDEX_W{1'b0}};
      chunk_reg <= {INDEX_W{1'b0}};
    end else begin
      gap_reg <= line_end && gap_enable_reg;
      if (start) begin
        running_reg <= 1'b1;
        lines_left_reg <= start_lines;
        vector_reg <= {INDEX_W{1'b0}};
        chunk_reg <= {INDEX_W{1'b0}};
      end else if (line_end) begin
        running_reg <= !fill_end;
        lines_left_reg <= lines_left_reg - 1'b1;
        vector_reg <= {INDEX_W{1'b0}};
        chunk_reg <= {INDEX_W{1'b0}};
      end else if (advance) begin
        vector_reg <= vector_reg + 1'b1;
        if (pop) begin
          chunk_reg <= chunk_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      previous_reg <= s_chunk_data;
    end
  end

  // Lanes at or past the head, and lanes before the end
  localparam [LANES-1:0] ALL_LANES = {LANES{1'b1}};
  wire [LANES-1:0] head_lanes = ALL_LANES << head_lane_reg;
  wire [LANES-1:0] end_lanes = ~(ALL_LANES << end_lane_reg);
  wire [LANES-1:0] inside_head = before_head ? {LANES{1'b0}} : at_head ? head_lanes : ALL_LANES;
  wire [LANES-1:0] inside_end = before_end ? ALL_LANES : at_end ? end_lanes : {LANES{1'b0}};
  wire [LANES-1:0] kept_lanes = inside_head & inside_end;

  wire [2*VECTOR_W-1:0] pair = {s_chunk_data, previous_reg};
  wire [VECTOR_W-1:0] vector;
  genvar lane;

  // Place the memory samples after the leading zeros
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_BITS:0] FROM_TOP = lane + LANES;
      wire [LANE_BITS:0] source = FROM_TOP - {1'b0, head_lane_reg};
      assign vector[lane*SAMPLE_W+:SAMPLE_W] = kept_lanes[lane] ?
          pair[source*SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!aresetn || flush) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= advance;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      m_last_reg <= line_end;
      m_fill_last_reg <= fill_end;
      m_data_reg <= vector;
    end
  end

  assign busy = running_reg || gap_reg;
  assign s_chunk_ready = active && needs_chunk;
  assign chunk_line_done = pop && (chunk_reg == final_chunk_reg);
  assign m_valid = m_valid_reg;
  assign m_last = m_last_reg;
  assign m_fill_last = m_fill_last_reg;
  assign m_data = m_data_reg;

endmodule
