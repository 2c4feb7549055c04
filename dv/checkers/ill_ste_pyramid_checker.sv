// Pyramid filter checker

`include "ill_ste_defs.vh"

module ill_ste_pyramid_checker #(
    parameter int BMODE = 0
) (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_fill_desc_valid,
    input logic s_fill_desc_ready,
    input logic [`ILL_FILL_W-1:0] s_fill_desc_data,
    input logic s_sample_valid,
    input logic s_sample_ready,
    input logic [`ILL_AXI_DATA_W-1:0] s_sample_data,
    input logic s_sample_last,
    input logic m_tile_wr_valid,
    input logic m_tile_wr_search,
    input logic [`ILL_SEARCH_ADDR_W-1:0] m_tile_wr_addr,
    input logic fill_done,
    input logic chunk_valid,
    input logic chunk_ready,
    input logic chunk_last,
    input logic chunk_line_done,
    input logic [2:0] stage_valid,
    input logic [2:0] stage_last,
    input logic writer_valid,
    input logic writer_last,
    input logic writer_fill_queued,
    input logic [`ILL_PITCH_W:0] writer_vector,
    input logic [`ILL_PITCH_W-1:0] writer_pitch,
    input logic launch,
    input logic mean_busy,
    input logic insert_chunk_valid,
    input logic [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] insert_chunk_data
);

  localparam int STAGES = 3;
  localparam int WORD_SAMPLES = `ILL_WORD_SAMPLES;
  localparam int HB_REACH = `ILL_HB_TAPS - 2;

  // Fields of the offered descriptor
  int   dlog;
  int   lines;
  int   pitch;
  int   memory_samples;
  int   line_length;
  int   decimation;
  int   mean_log;
  int   mean_head;
  int   mean_fetch;
  logic desc_take;
  logic chunk_take;

  assign dlog = int'(s_fill_desc_data[`ILL_FILL_DLOG]);
  assign lines = int'(s_fill_desc_data[`ILL_FILL_LINES]);
  assign pitch = int'(s_fill_desc_data[`ILL_FILL_PITCH]);
  assign memory_samples = int'(s_fill_desc_data[`ILL_FILL_MEM_SAMPLES]);
  assign line_length = int'(s_fill_desc_data[`ILL_FILL_ZEROS_BEFORE]) + memory_samples
      + int'(s_fill_desc_data[`ILL_FILL_ZEROS_AFTER]);
  assign decimation = 1 << dlog;
  assign mean_log = int'(s_fill_desc_data[`ILL_FILL_MEAN_LOG]);
  assign mean_head = int'(s_fill_desc_data[`ILL_FILL_MEAN_HEAD]);
  assign mean_fetch = int'(s_fill_desc_data[`ILL_FILL_MEAN_FETCH]);
  assign desc_take = s_fill_desc_valid && s_fill_desc_ready;
  assign chunk_take = chunk_valid && chunk_ready;

  // Outputs are low throughout reset, the readies in their handshake checkers
  reset_quiet :
  assert property (@(posedge aclk) !aresetn |-> !m_tile_wr_valid && !fill_done)
  else $error("%m: output active in reset");

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Inputs hold while waiting
  ill_handshake_checker #(
      .DATA_W(`ILL_FILL_W),
      .READY_RESET_LOW(1'b1)
  ) u_fill_desc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_fill_desc_valid),
      .ready(s_fill_desc_ready),
      .data(s_fill_desc_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_AXI_DATA_W + 1),
      .READY_RESET_LOW(1'b1)
  ) u_sample_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_sample_valid),
      .ready(s_sample_ready),
      .data({s_sample_data, s_sample_last})
  );

  // Descriptor geometry
  desc_length :
  assert property (desc_take |-> line_length == WORD_SAMPLES * pitch * decimation + HB_REACH * (decimation - 1))
  else $error("%m: line length %0d does not match pitch %0d at dlog %0d", line_length, pitch, dlog);

  desc_size :
  assert property (desc_take |-> (lines > 0) && (pitch > 0)
      && (lines * pitch <= (s_fill_desc_data[`ILL_FILL_SEARCH] ? `ILL_SEARCH_WORDS : `ILL_REF_WORDS)))
  else $error("%m: fill of %0d lines by %0d words does not fit", lines, pitch);

  // Lines of the DMA match the descriptor
  final_chunk_ends_line :
  assert property (chunk_line_done |-> chunk_take && chunk_last)
  else $error("%m: line's last chunk is not the end of a DMA line");

  if (BMODE == 0) begin : g_rf
    line_end_is_final_chunk :
    assert property (chunk_take && chunk_last |-> chunk_line_done)
    else $error("%m: DMA line ended before the descriptor's samples");

    no_mean_fields :
    assert property (desc_take |-> (mean_log == 0) && (mean_head == 0) && (mean_fetch == 0))
    else $error("%m: rf fill carries mean window fields");
  end else begin : g_bmode
    // The fetch covers the filter's samples and at most half a window on
    // each side, and the head copies fill what the frame start leaves out
    mean_window_legal :
    assert property (desc_take |-> (mean_log >= 4) && (mean_log <= 8))
    else $error("%m: mean window 2^%0d", mean_log);

    mean_fetch_extent :
    assert property (desc_take |-> (mean_head <= (1 << (mean_log - 1))) && (mean_fetch >= memory_samples)
        && (mean_head + mean_fetch <= memory_samples + (1 << mean_log)))
    else $error("%m: fetch of %0d samples with %0d head copies for %0d filter samples at window 2^%0d",
                mean_fetch, mean_head, memory_samples, mean_log);

    // Every centred sample is within the documented range
    for (genvar lane = 0; lane < `ILL_BEAT_SAMPLES; lane++) begin : g_lane
      mean_result_range :
      assert property (insert_chunk_valid |-> ($signed(insert_chunk_data[lane*`ILL_SAMPLE_W+:`ILL_SAMPLE_W]) >= -32640)
          && ($signed(insert_chunk_data[lane*`ILL_SAMPLE_W+:`ILL_SAMPLE_W]) <= 32640))
      else $error("%m: centred sample %0d out of range in lane %0d",
                  $signed(insert_chunk_data[lane*`ILL_SAMPLE_W+:`ILL_SAMPLE_W]), lane);
    end
  end

  // A fill starts only on an idle mean stage
  launch_mean_idle :
  assert property (launch |-> !mean_busy)
  else $error("%m: fill launched while the mean stage runs");

  flush_idles_mean :
  assert property (job_flush |=> !mean_busy)
  else $error("%m: mean stage still running after flush");

  // Each stage is idle in the cycle after a line, when it flushes its tail
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    stage_tail_free :
    assert property (stage_valid[stage] && stage_last[stage] |=> !stage_valid[stage])
    else $error("%m: stage %0d input in its tail cycle", stage + 1);
  end

  // The writer gets whole lines of a queued fill
  writer_has_fill :
  assert property (writer_valid |-> writer_fill_queued)
  else $error("%m: vector with no fill queued");

  writer_line_long :
  assert property (writer_valid && writer_last |-> int'(writer_vector) + 1 >= 2 * int'(writer_pitch))
  else $error("%m: line ended after %0d vectors, pitch %0d", int'(writer_vector) + 1, writer_pitch);

  // Tile writes
  ref_write_range :
  assert property (m_tile_wr_valid && !m_tile_wr_search |-> m_tile_wr_addr < `ILL_REF_WORDS)
  else $error("%m: reference write at %0d", m_tile_wr_addr);

  flush_quiets :
  assert property (job_flush |=> !m_tile_wr_valid && !fill_done)
  else $error("%m: write or fill done after flush");

  done_pulse :
  assert property (fill_done |=> !fill_done)
  else $error("%m: fill done held");

endmodule

// Pyramid filter mean stage checker

module ill_ste_pyramid_mean_checker #(
    parameter int QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic start,
    input logic [`ILL_MEAN_LOG_W-1:0] start_log,
    input logic [`ILL_MEAN_HEAD_W-1:0] start_head,
    input logic busy,
    input logic s_chunk_valid,
    input logic s_chunk_ready,
    input logic chunk_line_done,
    input logic m_chunk_valid,
    input logic m_chunk_ready,
    input logic [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] m_chunk_data,
    input logic line_end,
    input logic pop,
    input logic [`ILL_SAMPLES_W-$clog2(`ILL_BEAT_SAMPLES):0] chunk_count,
    input logic [`ILL_SAMPLES_W-$clog2(`ILL_BEAT_SAMPLES):0] chunks,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] credits,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic queue_push,
    input logic queue_ready,
    input logic [5:0] stage_main
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!aresetn);

  // Start only when idle, with a legal window and head
  start_idle :
  assert property (start |-> !busy)
  else $error("%m: mean stage started while running");

  start_geometry :
  assert property (start |-> (start_log >= 4) && (start_log <= 8) && (int'(start_head) <= (1 << (start_log - 1))))
  else $error("%m: start with window 2^%0d and %0d head copies", start_log, start_head);

  // A start may overlap results still in flight, which read the window
  logic [`ILL_MEAN_LOG_W-1:0] window_log_reg;

  always_ff @(posedge clk) begin
    if (start) begin
      window_log_reg <= start_log;
    end
  end

  window_kept_in_flight :
  assert property (start && (stage_main != '0) |-> start_log == window_log_reg)
  else $error("%m: window changed from 2^%0d to 2^%0d under results in flight", $sampled(window_log_reg),
              $sampled(start_log));

  // Input handshake: ready only with a chunk to take
  ready_with_valid :
  assert property (s_chunk_ready |-> s_chunk_valid)
  else $error("%m: chunk ready without a chunk");

  ready_while_running :
  assert property (s_chunk_ready |-> busy)
  else $error("%m: chunk ready while idle");

  pop_is_transfer :
  assert property (pop == (s_chunk_valid && s_chunk_ready))
  else $error("%m: chunk count step differs from the handshake");

  line_done_taken :
  assert property (chunk_line_done |-> s_chunk_valid && s_chunk_ready)
  else $error("%m: line done without taking its final chunk");

  // Exactly the final fetched chunk of a line releases the rest of its beat
  line_done_on_final_chunk :
  assert property (chunk_line_done == (pop && (int'(chunk_count) + 1 == int'(chunks))))
  else $error("%m: line done at chunk %0d of %0d", $sampled(chunk_count), $sampled(chunks));

  chunk_count_in_range :
  assert property (busy |-> chunk_count <= chunks)
  else $error("%m: chunk %0d of %0d", $sampled(chunk_count), $sampled(chunks));

  // The stage goes idle only at the end of a fill or on a flush
  idle_after_fill :
  assert property (busy && !line_end && !flush |=> busy)
  else $error("%m: mean stage stopped inside a line");

  // Every fetched chunk of a line is taken by the line's last vector
  line_takes_all :
  assert property (line_end |-> (int'(chunk_count) + int'(pop)) == int'(chunks))
  else $error("%m: line ended after %0d of %0d chunks", int'(chunk_count) + int'(pop), chunks);

  // Credits, results in flight and queued results always add up to the queue
  credits_balance :
  assert property (int'(credits) + int'(queue_count) + $countones(stage_main) == QUEUE_DEPTH)
  else $error("%m: %0d credits, %0d queued, %0d in flight", credits, queue_count, $countones(stage_main));

  queue_never_full :
  assert property (queue_push |-> queue_ready)
  else $error("%m: result pushed into a full queue");

  // Output handshake
  ill_handshake_checker #(
      .DATA_W(`ILL_BEAT_SAMPLES * `ILL_SAMPLE_W)
  ) u_chunk_handshake (
      .aclk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .valid(m_chunk_valid),
      .ready(m_chunk_ready),
      .data(m_chunk_data)
  );

  // A flush empties the stage and returns every credit
  flush_empties :
  assert property (flush |=> !busy && !m_chunk_valid && (int'(credits) == QUEUE_DEPTH) && (stage_main == '0))
  else $error("%m: %0d credits and results %b in flight after flush", credits, stage_main);

endmodule
