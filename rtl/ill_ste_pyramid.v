// Pyramid filter

`include "ill_ste_defs.vh"

module ill_ste_pyramid #(
    parameter BMODE = 0
) (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire s_fill_desc_valid,
    output wire s_fill_desc_ready,
    input wire [`ILL_FILL_W-1:0] s_fill_desc_data,
    input wire s_sample_valid,
    output wire s_sample_ready,
    input wire [`ILL_AXI_DATA_W-1:0] s_sample_data,
    input wire s_sample_last,
    output wire m_tile_wr_valid,
    output wire m_tile_wr_search,
    output wire m_tile_wr_half,
    output wire [`ILL_SEARCH_ADDR_W-1:0] m_tile_wr_addr,
    output wire [`ILL_WORD_W-1:0] m_tile_wr_data,
    output wire fill_done,
    output wire fill_done_search,
    output wire fill_done_half
);

  // Widths
  localparam DESC_W = `ILL_FILL_W;
  localparam VECTOR_W = `ILL_BEAT_SAMPLES * `ILL_SAMPLE_W;
  localparam DLOG_W = `ILL_DLOG_W;
  localparam PITCH_W = `ILL_PITCH_W;
  localparam ZEROS_W = 10;
  localparam MEMORY_W = 14;
  localparam STAGES = 3;

  // Writer queue: search, half and pitch of every launched fill
  localparam INFO_W = PITCH_W + 2;
  localparam INFO_DEPTH = 2;
  localparam INFO_COUNT_W = $clog2(INFO_DEPTH + 1);

  // Waiting descriptor
  reg pending_valid_reg;
  reg [DESC_W-1:0] pending_reg;

  // Launched fill
  reg [DLOG_W-1:0] path_dlog_reg;

  wire pending_search = pending_reg[`ILL_FILL_SEARCH];
  wire pending_half = pending_reg[`ILL_FILL_HALF];
  wire [DLOG_W-1:0] pending_dlog = pending_reg[`ILL_FILL_DLOG];
  wire [`ILL_LINES_W-1:0] pending_lines = pending_reg[`ILL_FILL_LINES];
  wire [PITCH_W-1:0] pending_pitch = pending_reg[`ILL_FILL_PITCH];
  wire [ZEROS_W-1:0] pending_zeros_before = pending_reg[`ILL_FILL_ZEROS_BEFORE];
  wire [MEMORY_W-1:0] pending_memory_samples = pending_reg[`ILL_FILL_MEM_SAMPLES];
  wire [ZEROS_W-1:0] pending_zeros_after = pending_reg[`ILL_FILL_ZEROS_AFTER];
  wire [`ILL_MEAN_LOG_W-1:0] pending_mean_log = pending_reg[`ILL_FILL_MEAN_LOG];
  wire [`ILL_MEAN_HEAD_W-1:0] pending_mean_head = pending_reg[`ILL_FILL_MEAN_HEAD];
  wire [MEMORY_W-1:0] pending_mean_fetch = pending_reg[`ILL_FILL_MEAN_FETCH];

  // Writer queue
  wire info_ready;
  wire info_valid;
  wire [INFO_W-1:0] info_data;
  wire [INFO_COUNT_W-1:0] info_count;
  wire info_pop;

  // Chunks between unpack and zero insertion
  wire chunk_valid;
  wire chunk_ready;
  wire [VECTOR_W-1:0] chunk_data;
  wire chunk_last;
  wire chunk_line_done;
  wire insert_busy;
  wire mean_busy;

  // Zero insertion start, held behind the mean stage in the bmode build
  wire insert_free;
  wire insert_start;
  wire [`ILL_LINES_W-1:0] insert_lines;
  wire [ZEROS_W-1:0] insert_zeros_before;
  wire [MEMORY_W-1:0] insert_memory_samples;
  wire [ZEROS_W-1:0] insert_zeros_after;
  wire insert_gap;

  // Chunks into zero insertion
  wire insert_chunk_valid;
  wire insert_chunk_ready;
  wire [VECTOR_W-1:0] insert_chunk_data;
  wire insert_line_done;

  // Vector streams: index 0 is the zero-inserted line, index k the output
  // of stage k
  wire [STAGES:0] vector_valid;
  wire [STAGES:0] vector_last;
  wire [STAGES:0] vector_fill_last;
  wire [VECTOR_W-1:0] vector_data[0:STAGES];

  // Stages must drain before the decimation changes, because each
  // decimation takes its own path to the writer. A level uses one
  // decimation, so this waits once per level.
  wire same_path = (pending_dlog == path_dlog_reg) || !info_valid;
  wire launch = pending_valid_reg && insert_free && !mean_busy && info_ready && same_path;
  wire take_desc = s_fill_desc_valid && !pending_valid_reg;

  // Hold one descriptor until it can launch
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pending_valid_reg <= 1'b0;
    end else if (take_desc) begin
      pending_valid_reg <= 1'b1;
    end else if (launch) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (take_desc) begin
      pending_reg <= s_fill_desc_data;
    end
  end

  // Select the path of the launched fill
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      path_dlog_reg <= {DLOG_W{1'b0}};
    end else if (launch) begin
      path_dlog_reg <= pending_dlog;
    end
  end

  // Queue the fill for the writer
  ill_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(launch),
      .s_ready(info_ready),
      .s_data({pending_search, pending_half, pending_pitch}),
      .m_valid(info_valid),
      .m_ready(info_pop),
      .m_data(info_data),
      .count(info_count)
  );

  // Unpack the samples
  ill_ste_pyramid_unpack #(
      .BMODE(BMODE)
  ) u_unpack (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_sample_valid(s_sample_valid),
      .s_sample_ready(s_sample_ready),
      .s_sample_data(s_sample_data),
      .s_sample_last(s_sample_last),
      .m_chunk_valid(chunk_valid),
      .m_chunk_ready(chunk_ready),
      .m_chunk_data(chunk_data),
      .m_chunk_last(chunk_last),
      .chunk_line_done(chunk_line_done)
  );

  // Remove the local mean of envelope lines
  generate
    if (BMODE) begin : g_mean
      reg insert_pending_reg;
      reg [`ILL_LINES_W-1:0] insert_lines_reg;
      reg [ZEROS_W-1:0] insert_zeros_before_reg;
      reg [MEMORY_W-1:0] insert_memory_samples_reg;
      reg [ZEROS_W-1:0] insert_zeros_after_reg;
      reg insert_gap_reg;

      // Hold the launched fill until zero insertion finishes the one before,
      // so the mean stage starts its first line while the last drains.
      always @(posedge aclk) begin
        if (!aresetn || job_flush) begin
          insert_pending_reg <= 1'b0;
        end else if (launch) begin
          insert_pending_reg <= 1'b1;
        end else if (insert_start) begin
          insert_pending_reg <= 1'b0;
        end
      end

      always @(posedge aclk) begin
        if (launch) begin
          insert_lines_reg <= pending_lines;
          insert_zeros_before_reg <= pending_zeros_before;
          insert_memory_samples_reg <= pending_memory_samples;
          insert_zeros_after_reg <= pending_zeros_after;
          insert_gap_reg <= (pending_dlog != {DLOG_W{1'b0}});
        end
      end

      assign insert_start = insert_pending_reg && !insert_busy;
      assign insert_free = !insert_pending_reg || insert_start;
      assign insert_lines = insert_lines_reg;
      assign insert_zeros_before = insert_zeros_before_reg;
      assign insert_memory_samples = insert_memory_samples_reg;
      assign insert_zeros_after = insert_zeros_after_reg;
      assign insert_gap = insert_gap_reg;

      ill_ste_pyramid_mean #(
          .MEMORY_W(MEMORY_W)
      ) u_mean (
          .clk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .start(launch),
          .start_lines(pending_lines),
          .start_log(pending_mean_log),
          .start_head(pending_mean_head),
          .start_fetch_samples(pending_mean_fetch),
          .start_memory_samples(pending_memory_samples),
          .busy(mean_busy),
          .s_chunk_valid(chunk_valid),
          .s_chunk_ready(chunk_ready),
          .s_chunk_data(chunk_data),
          .chunk_line_done(chunk_line_done),
          .m_chunk_valid(insert_chunk_valid),
          .m_chunk_ready(insert_chunk_ready),
          .m_chunk_data(insert_chunk_data)
      );

      // The mean stage counts the fetched chunks of a line itself.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_line_done = insert_line_done;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_plain
      assign insert_start = launch;
      assign insert_free = !insert_busy;
      assign insert_lines = pending_lines;
      assign insert_zeros_before = pending_zeros_before;
      assign insert_memory_samples = pending_memory_samples;
      assign insert_zeros_after = pending_zeros_after;
      assign insert_gap = (pending_dlog != {DLOG_W{1'b0}});
      assign mean_busy = 1'b0;
      assign insert_chunk_valid = chunk_valid;
      assign chunk_ready = insert_chunk_ready;
      assign insert_chunk_data = chunk_data;
      assign chunk_line_done = insert_line_done;

      // The rf build takes its samples as they are.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_mean = (|pending_mean_log) || (|pending_mean_head) || (|pending_mean_fetch);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Insert the zeros around each line
  ill_ste_pyramid_insert #(
      .ZEROS_W (ZEROS_W),
      .MEMORY_W(MEMORY_W)
  ) u_insert (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .start(insert_start),
      .start_lines(insert_lines),
      .start_zeros_before(insert_zeros_before),
      .start_memory_samples(insert_memory_samples),
      .start_zeros_after(insert_zeros_after),
      .start_gap(insert_gap),
      .busy(insert_busy),
      .s_chunk_valid(insert_chunk_valid),
      .s_chunk_ready(insert_chunk_ready),
      .s_chunk_data(insert_chunk_data),
      .chunk_line_done(insert_line_done),
      .m_valid(vector_valid[0]),
      .m_last(vector_last[0]),
      .m_fill_last(vector_fill_last[0]),
      .m_data(vector_data[0])
  );

  // Cascade the decimators, each fed only while the path uses it
  genvar stage;
  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
      localparam [DLOG_W-1:0] STAGE_INDEX = stage;

      ill_ste_halfband u_halfband (
          .clk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .s_valid(vector_valid[stage-1] && (path_dlog_reg >= STAGE_INDEX)),
          .s_last(vector_last[stage-1]),
          .s_fill_last(vector_fill_last[stage-1]),
          .s_data(vector_data[stage-1]),
          .m_valid(vector_valid[stage]),
          .m_last(vector_last[stage]),
          .m_fill_last(vector_fill_last[stage]),
          .m_data(vector_data[stage])
      );
    end
  endgenerate

  // Write the last stage of the path into the tile
  ill_ste_pyramid_writer u_writer (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(vector_valid[path_dlog_reg]),
      .s_last(vector_last[path_dlog_reg]),
      .s_fill_last(vector_fill_last[path_dlog_reg]),
      .s_data(vector_data[path_dlog_reg]),
      .fill_search(info_data[INFO_W-1]),
      .fill_half(info_data[INFO_W-2]),
      .fill_pitch(info_data[PITCH_W-1:0]),
      .fill_pop(info_pop),
      .m_tile_wr_valid(m_tile_wr_valid),
      .m_tile_wr_search(m_tile_wr_search),
      .m_tile_wr_half(m_tile_wr_half),
      .m_tile_wr_addr(m_tile_wr_addr),
      .m_tile_wr_data(m_tile_wr_data),
      .fill_done(fill_done),
      .fill_done_search(fill_done_search),
      .fill_done_half(fill_done_half)
  );

  // The end-of-line flag only feeds the checker, and the queue occupancy is
  // not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_watch = chunk_last || (|info_count);
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_fill_desc_ready = !pending_valid_reg && aresetn;

endmodule
