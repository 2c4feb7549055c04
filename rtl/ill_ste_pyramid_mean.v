// Pyramid filter local mean removal

`include "ill_ste_defs.vh"

module ill_ste_pyramid_mean #(
    parameter MEMORY_W = 14
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire start,
    input wire [`ILL_LINES_W-1:0] start_lines,
    input wire [`ILL_MEAN_LOG_W-1:0] start_log,
    input wire [`ILL_MEAN_HEAD_W-1:0] start_head,
    input wire [MEMORY_W-1:0] start_fetch_samples,
    input wire [MEMORY_W-1:0] start_memory_samples,
    output wire busy,
    input wire s_chunk_valid,
    output wire s_chunk_ready,
    input wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] s_chunk_data,
    output wire chunk_line_done,
    output wire m_chunk_valid,
    input wire m_chunk_ready,
    output wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] m_chunk_data
);

  // Widths
  localparam LINES_W = `ILL_LINES_W;
  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam LANES = `ILL_BEAT_SAMPLES;
  localparam LANE_BITS = $clog2(LANES);
  localparam VECTOR_W = LANES * SAMPLE_W;
  localparam BYTE_W = 8;
  localparam BYTES_W = LANES * BYTE_W;
  localparam LOG_W = `ILL_MEAN_LOG_W;
  localparam HEAD_W = `ILL_MEAN_HEAD_W;
  localparam LENGTH_W = MEMORY_W + 1;
  localparam INDEX_W = LENGTH_W - LANE_BITS;
  localparam HEAD_INDEX_W = HEAD_W - LANE_BITS;
  localparam [LANES-1:0] ALL_LANES = {LANES{1'b1}};

  // Window sizes, in vectors of eight samples
  localparam MAX_LOG = 8;
  localparam DELAY_VECTORS = (1 << MAX_LOG) / LANES;
  localparam [LOG_W-1:0] LANE_LOG = LANE_BITS[LOG_W-1:0];

  // Sum widths
  localparam DIFF_W = BYTE_W + 1;
  localparam QUAD_W = DIFF_W + 2;
  localparam PREFIX_W = DIFF_W + LANE_BITS;
  localparam SUM_W = BYTE_W + MAX_LOG;

  // Output scaling
  localparam MIN_LOG = 4;
  localparam SCALE_SHIFT = 7;
  localparam SUM_RAISE = SCALE_SHIFT - MIN_LOG;
  localparam RAISED_W = SUM_W + SUM_RAISE;
  localparam [LOG_W-1:0] MIN_LOG_CODE = MIN_LOG[LOG_W-1:0];

  // Output queue, with a credit for every entry
  localparam QUEUE_DEPTH = 8;
  localparam CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDITS = QUEUE_DEPTH;

  // Line geometry of the fill
  reg [LOG_W-1:0] log_reg;
  reg [HEAD_INDEX_W-1:0] head_index_reg;
  reg [LANE_BITS-1:0] head_lane_reg;
  reg [INDEX_W-1:0] end_index_reg;
  reg [LANE_BITS-1:0] end_lane_reg;
  reg [INDEX_W-1:0] chunks_reg;
  reg [INDEX_W-1:0] final_chunk_reg;
  reg [INDEX_W-1:0] prologue_reg;
  reg [INDEX_W-1:0] final_vector_reg;

  // Progress through the extended line
  reg running_reg;
  reg [LINES_W-1:0] lines_left_reg;
  reg [INDEX_W-1:0] vector_reg;
  reg [INDEX_W-1:0] chunk_reg;
  reg [BYTES_W-1:0] previous_reg;
  reg [BYTE_W-1:0] last_reg;
  reg [CREDIT_W-1:0] credit_reg;

  // Extended vector and the delay line behind it
  reg x_valid_reg;
  reg x_first_reg;
  reg x_main_reg;
  reg [BYTES_W-1:0] x_reg;
  reg [BYTES_W-1:0] delay_reg[0:DELAY_VECTORS-1];

  // Difference, prefix, sum and level stages
  reg diff_valid_reg;
  reg diff_first_reg;
  reg diff_main_reg;
  reg [BYTES_W-1:0] diff_centre_reg;
  reg [LANES*DIFF_W-1:0] diff_reg;
  reg quad_valid_reg;
  reg quad_first_reg;
  reg quad_main_reg;
  reg [BYTES_W-1:0] quad_centre_reg;
  reg [LANES*QUAD_W-1:0] quad_reg;
  reg prefix_valid_reg;
  reg prefix_first_reg;
  reg prefix_main_reg;
  reg [BYTES_W-1:0] prefix_centre_reg;
  reg [LANES*PREFIX_W-1:0] prefix_reg;
  reg [PREFIX_W-1:0] total_reg;
  reg [SUM_W-1:0] running_sum_reg;
  reg sum_valid_reg;
  reg [BYTES_W-1:0] sum_centre_reg;
  reg [LANES*SUM_W-1:0] sum_reg;
  reg level_valid_reg;
  reg [VECTOR_W-1:0] level_reg;

  wire [LENGTH_W-1:0] head_wide = {{(LENGTH_W - HEAD_W) {1'b0}}, start_head};
  wire [LENGTH_W-1:0] fetch_end = head_wide + {1'b0, start_fetch_samples};

  // Only the vector index of these sums is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LENGTH_W-1:0] fetch_rounded = {1'b0, start_fetch_samples} + (LANES - 1);
  wire [LENGTH_W-1:0] memory_rounded = {1'b0, start_memory_samples} + (LANES - 1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] start_chunks = fetch_rounded[LENGTH_W-1:LANE_BITS];
  wire [INDEX_W-1:0] start_outputs = memory_rounded[LENGTH_W-1:LANE_BITS];
  wire [INDEX_W-1:0] start_prologue = {{(INDEX_W - 1) {1'b0}}, 1'b1} << (start_log - LANE_LOG);

  wire [INDEX_W-1:0] head_index = {{(INDEX_W - HEAD_INDEX_W) {1'b0}}, head_index_reg};
  wire before_head = (vector_reg < head_index);
  wire at_head = (vector_reg == head_index);
  wire before_end = (vector_reg < end_index_reg);
  wire at_end = (vector_reg == end_index_reg);
  wire needs_chunk = !before_head && (chunk_reg != chunks_reg);
  wire in_main = (vector_reg >= prologue_reg);
  wire wait_chunk = before_head || needs_chunk;
  wire queue_room = !in_main || (credit_reg != {CREDIT_W{1'b0}});
  wire advance = running_reg && queue_room && (!wait_chunk || s_chunk_valid);
  wire pop = advance && needs_chunk;
  wire line_end = advance && (vector_reg == final_vector_reg);
  wire fill_end = line_end && (lines_left_reg == {{(LINES_W - 1) {1'b0}}, 1'b1});
  wire queue_push = level_valid_reg;
  wire queue_ready;
  wire [CREDIT_W-1:0] queue_count;
  wire queue_pop = m_chunk_valid && m_chunk_ready;

  // Load the line geometry. The extended line holds the head copies of the
  // first sample, the fetched samples and tail copies of the last. A start
  // can overlap the last vectors of the previous fill in the pipeline, which
  // is safe because the window is a job setting.
  always @(posedge clk) begin
    if (!aresetn) begin
      log_reg <= MIN_LOG_CODE;
      head_index_reg <= {HEAD_INDEX_W{1'b0}};
      head_lane_reg <= {LANE_BITS{1'b0}};
      end_index_reg <= {INDEX_W{1'b0}};
      end_lane_reg <= {LANE_BITS{1'b0}};
      chunks_reg <= {INDEX_W{1'b0}};
      final_chunk_reg <= {INDEX_W{1'b0}};
      prologue_reg <= {INDEX_W{1'b0}};
      final_vector_reg <= {INDEX_W{1'b0}};
    end else if (start) begin
      log_reg <= start_log;
      head_index_reg <= start_head[HEAD_W-1:LANE_BITS];
      head_lane_reg <= start_head[LANE_BITS-1:0];
      end_index_reg <= fetch_end[LENGTH_W-1:LANE_BITS];
      end_lane_reg <= fetch_end[LANE_BITS-1:0];
      chunks_reg <= start_chunks;
      final_chunk_reg <= start_chunks - 1'b1;
      prologue_reg <= start_prologue;
      final_vector_reg <= start_outputs + start_prologue - 1'b1;
    end
  end

  // Step through the vectors and lines of the fill
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      running_reg <= 1'b0;
      lines_left_reg <= {LINES_W{1'b0}};
      vector_reg <= {INDEX_W{1'b0}};
      chunk_reg <= {INDEX_W{1'b0}};
    end else if (start) begin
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

  // Count the free queue entries, taken when a main vector enters
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      credit_reg <= CREDITS;
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, advance && in_main}
          + {{(CREDIT_W - 1) {1'b0}}, queue_pop};
    end
  end

  // Gather the envelope bytes of the chunks. The unpack stage zero-extends
  // every byte, so the upper half of each lane is not read.
  wire [BYTES_W-1:0] chunk_bytes;
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_byte
      assign chunk_bytes[lane*BYTE_W+:BYTE_W] = s_chunk_data[lane*SAMPLE_W+:BYTE_W];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [VECTOR_W-1:0] unused_chunk = s_chunk_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (pop) begin
      previous_reg <= chunk_bytes;
    end
  end

  // Lanes at or past the head, and lanes before the end of the fetch
  wire [LANES-1:0] head_lanes = ALL_LANES << head_lane_reg;
  wire [LANES-1:0] end_lanes = ~(ALL_LANES << end_lane_reg);
  wire [LANES-1:0] inside_head = before_head ? {LANES{1'b0}} : at_head ? head_lanes : ALL_LANES;
  wire [LANES-1:0] inside_end = before_end ? ALL_LANES : at_end ? end_lanes : {LANES{1'b0}};

  // Place the fetched samples after the head copies
  wire [2*BYTES_W-1:0] pair = {chunk_bytes, previous_reg};
  wire [BYTES_W-1:0] fetched;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_place
      localparam [LANE_BITS:0] FROM_TOP = lane + LANES;
      wire [LANE_BITS:0] source = FROM_TOP - {1'b0, head_lane_reg};
      assign fetched[lane*BYTE_W+:BYTE_W] = pair[source*BYTE_W+:BYTE_W];
    end
  endgenerate

  // Repeat the line's first and last samples beyond the fetch. The first
  // sample is chunk 0, which waits at the input until the head is done.
  wire [LANE_BITS-1:0] end_lane_before = end_lane_reg - 1'b1;
  wire end_inside = at_end && (end_lane_reg != {LANE_BITS{1'b0}});
  wire [BYTE_W-1:0] head_value = chunk_bytes[BYTE_W-1:0];
  wire [BYTE_W-1:0] tail_value = end_inside ? fetched[end_lane_before*BYTE_W+:BYTE_W] : last_reg;
  wire [BYTES_W-1:0] extended;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_extend
      assign extended[lane*BYTE_W+:BYTE_W] = !inside_head[lane] ? head_value :
          !inside_end[lane] ? tail_value : fetched[lane*BYTE_W+:BYTE_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      x_reg <= extended;
      x_first_reg <= (vector_reg == {INDEX_W{1'b0}});
      x_main_reg <= in_main;
      last_reg <= extended[BYTES_W-1-:BYTE_W];
    end
  end

  // Step the valid flags down the pipeline
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      x_valid_reg <= 1'b0;
      diff_valid_reg <= 1'b0;
      quad_valid_reg <= 1'b0;
      prefix_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
      level_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= advance;
      diff_valid_reg <= x_valid_reg;
      quad_valid_reg <= diff_valid_reg;
      prefix_valid_reg <= quad_valid_reg;
      sum_valid_reg <= prefix_valid_reg && prefix_main_reg;
      level_valid_reg <= sum_valid_reg;
    end
  end

  // Shift the delay line by one vector
  integer slot;
  always @(posedge clk) begin
    if (x_valid_reg) begin
      delay_reg[0] <= x_reg;
      for (slot = 1; slot < DELAY_VECTORS; slot = slot + 1) begin
        delay_reg[slot] <= delay_reg[slot-1];
      end
    end
  end

  // Tap the vectors a window and half a window back
  reg [BYTES_W-1:0] window_back;
  reg [BYTES_W-1:0] centre;
  always @(*) begin
    case (log_reg)
      4'd4: begin
        window_back = delay_reg[1];
        centre = delay_reg[0];
      end
      4'd5: begin
        window_back = delay_reg[3];
        centre = delay_reg[1];
      end
      4'd6: begin
        window_back = delay_reg[7];
        centre = delay_reg[3];
      end
      4'd7: begin
        window_back = delay_reg[15];
        centre = delay_reg[7];
      end
      default: begin
        window_back = delay_reg[31];
        centre = delay_reg[15];
      end
    endcase
  end

  // Carry the line flags and centre bytes beside the sums
  always @(posedge clk) begin
    if (x_valid_reg) begin
      diff_first_reg  <= x_first_reg;
      diff_main_reg   <= x_main_reg;
      diff_centre_reg <= centre;
    end
    if (diff_valid_reg) begin
      quad_first_reg  <= diff_first_reg;
      quad_main_reg   <= diff_main_reg;
      quad_centre_reg <= diff_centre_reg;
    end
    if (quad_valid_reg) begin
      prefix_first_reg  <= quad_first_reg;
      prefix_main_reg   <= quad_main_reg;
      prefix_centre_reg <= quad_centre_reg;
    end
    if (prefix_valid_reg) begin
      sum_centre_reg <= prefix_centre_reg;
    end
  end

  // Subtract the leaving vector from the entering one. The prologue of a
  // line has no leaving vector.
  wire [BYTES_W-1:0] leaving = x_main_reg ? window_back : {BYTES_W{1'b0}};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_diff
      always @(posedge clk) begin
        if (x_valid_reg) begin
          diff_reg[lane*DIFF_W+:DIFF_W] <= {1'b0, x_reg[lane*BYTE_W+:BYTE_W]}
              - {1'b0, leaving[lane*BYTE_W+:BYTE_W]};
        end
      end
    end
  endgenerate

  // Form the prefix sums within each half of the vector
  function [QUAD_W-1:0] widen_diff;
    input [DIFF_W-1:0] value;
    begin
      widen_diff = {{(QUAD_W - DIFF_W) {value[DIFF_W-1]}}, value};
    end
  endfunction

  function [PREFIX_W-1:0] widen_quad;
    input [QUAD_W-1:0] value;
    begin
      widen_quad = {{(PREFIX_W - QUAD_W) {value[QUAD_W-1]}}, value};
    end
  endfunction

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_quad
      localparam BASE = 4 * half;
      wire [QUAD_W-1:0] d0 = widen_diff(diff_reg[(BASE+0)*DIFF_W+:DIFF_W]);
      wire [QUAD_W-1:0] d1 = widen_diff(diff_reg[(BASE+1)*DIFF_W+:DIFF_W]);
      wire [QUAD_W-1:0] d2 = widen_diff(diff_reg[(BASE+2)*DIFF_W+:DIFF_W]);
      wire [QUAD_W-1:0] d3 = widen_diff(diff_reg[(BASE+3)*DIFF_W+:DIFF_W]);
      wire [QUAD_W-1:0] low_pair = d0 + d1;

      always @(posedge clk) begin
        if (diff_valid_reg) begin
          quad_reg[(BASE+0)*QUAD_W+:QUAD_W] <= d0;
          quad_reg[(BASE+1)*QUAD_W+:QUAD_W] <= low_pair;
          quad_reg[(BASE+2)*QUAD_W+:QUAD_W] <= low_pair + d2;
          quad_reg[(BASE+3)*QUAD_W+:QUAD_W] <= low_pair + d2 + d3;
        end
      end
    end
  endgenerate

  // Complete the prefixes: prefix t sums the differences of lanes below t
  wire [PREFIX_W-1:0] low_total = widen_quad(quad_reg[3*QUAD_W+:QUAD_W]);
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_prefix
      if (lane == 0) begin : g_zero
        always @(posedge clk) begin
          if (quad_valid_reg) begin
            prefix_reg[0+:PREFIX_W] <= {PREFIX_W{1'b0}};
          end
        end
      end else if (lane <= 4) begin : g_low
        always @(posedge clk) begin
          if (quad_valid_reg) begin
            prefix_reg[lane*PREFIX_W+:PREFIX_W] <= widen_quad(quad_reg[(lane-1)*QUAD_W+:QUAD_W]);
          end
        end
      end else begin : g_high
        always @(posedge clk) begin
          if (quad_valid_reg) begin
            prefix_reg[lane*PREFIX_W+:PREFIX_W] <= low_total +
                widen_quad(quad_reg[(lane-1)*QUAD_W+:QUAD_W]);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (quad_valid_reg) begin
      total_reg <= low_total + widen_quad(quad_reg[7*QUAD_W+:QUAD_W]);
    end
  end

  // Carry the window sum along the line. The sum restarts at a line's first
  // vector, and only main vectors leave a result.
  wire [SUM_W-1:0] window_sum = prefix_first_reg ? {SUM_W{1'b0}} : running_sum_reg;

  function [SUM_W-1:0] widen_prefix;
    input [PREFIX_W-1:0] value;
    begin
      widen_prefix = {{(SUM_W - PREFIX_W) {value[PREFIX_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (prefix_valid_reg) begin
      running_sum_reg <= window_sum + widen_prefix(total_reg);
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sum
      always @(posedge clk) begin
        if (prefix_valid_reg) begin
          sum_reg[lane*SUM_W+:SUM_W] <= window_sum +
              widen_prefix(prefix_reg[lane*PREFIX_W+:PREFIX_W]);
        end
      end
    end
  endgenerate

  // Remove the mean as 128 e - S 2^(7 - m). For the largest window this is
  // 128 e - floor(S / 2), which is the half-up rounding of the definition.
  wire [LOG_W-1:0] sum_shift = log_reg - MIN_LOG_CODE;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_level
      wire [SAMPLE_W-1:0] scaled_centre = {
        1'b0, sum_centre_reg[lane*BYTE_W+:BYTE_W], {SCALE_SHIFT{1'b0}}
      };
      wire [RAISED_W-1:0] raised_sum = {sum_reg[lane*SUM_W+:SUM_W], {SUM_RAISE{1'b0}}} >> sum_shift;

      always @(posedge clk) begin
        if (sum_valid_reg) begin
          level_reg[lane*SAMPLE_W+:SAMPLE_W] <= scaled_centre - raised_sum[SAMPLE_W-1:0];
        end
      end

      // The raised sum is at most 32,640, so its top bits are always zero.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_raised = |raised_sum[RAISED_W-1:SAMPLE_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  ill_fifo #(
      .WIDTH(VECTOR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data(level_reg),
      .m_valid(m_chunk_valid),
      .m_ready(m_chunk_ready),
      .m_data(m_chunk_data),
      .count(queue_count)
  );

  // Credits keep the queue from overflowing, so its ready and occupancy
  // only feed the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_queue = queue_ready || (|queue_count);
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = running_reg;
  assign s_chunk_ready = advance && needs_chunk;
  assign chunk_line_done = pop && (chunk_reg == final_chunk_reg);

endmodule
