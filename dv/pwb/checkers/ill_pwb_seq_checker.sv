// Beamformer sequencer checker

`include "ill_pwb_defs.vh"

module ill_pwb_seq_checker (
    input logic aclk,
    input logic aresetn,

    // Ports
    input logic s_job_valid,
    input logic s_job_ready,
    input logic job_done,
    input logic [`ILL_PWB_CODE_W-1:0] done_code,
    input logic checking,
    input logic plan_valid,
    input logic [`ILL_PWB_ROWS_W-1:0] plan_rows,
    input logic job_flush,
    input logic m_desc_valid,
    input logic m_desc_ready,
    input logic [`ILL_ADDR_W-1:0] m_desc_addr,
    input logic m_fill_valid,
    input logic m_fill_ready,
    input logic [`ILL_PWB_FD_W-1:0] m_fill_data,
    input logic fill_done,
    input logic [1:0] half_filled,
    input logic [1:0] half_release,
    input logic m_pass_valid,
    input logic m_pass_ready,
    input logic [`ILL_PWB_PD_W-1:0] m_pass_data,
    input logic m_cpass_valid,
    input logic m_cpass_ready,
    input logic [`ILL_PWB_PD_W-1:0] m_cpass_data,
    input logic m_seg_valid,
    input logic m_seg_ready,
    input logic [`ILL_PWB_SD_W-1:0] m_seg_data,
    input logic out_done,
    input logic dma_error,
    input logic dma_quiet,

    // Job fields and planner
    input logic [`ILL_PWB_ANGLE_W-1:0] angle_last,
    input logic [`ILL_PWB_PASS_W-1:0] pass_last,
    input logic [`ILL_PWB_ROW_W-1:0] row_first,
    input logic [`ILL_PWB_ROW_W-1:0] row_last,
    input logic plan_closing,
    input logic [`ILL_PWB_ROWS_W-1:0] plan_good
);

  localparam STREAMS = 2;
  localparam ACC_WORDS_W = `ILL_PWB_PASS_W + `ILL_PWB_ROWS_W;
  localparam [ACC_WORDS_W-1:0] ACC_DEPTH = `ILL_PWB_ACC_DEPTH;
  localparam [ACC_WORDS_W-1:0] WORD_ROUND = `ILL_PWB_ACC_ROWS - 1;
  localparam SAMPLE_BITS = $clog2(`ILL_PWB_WORD_SAMPLES);

  logic job_running_reg;
  logic abort_seen_reg;
  logic [1:0] owned_reg;
  logic [1:0] outstanding_reg;
  logic fill_held_reg;
  logic pass_held_reg;
  logic cpass_held_reg;
  logic seg_held_reg;
  logic seg_last_seen_reg;

  logic fill_push;
  logic seg_push;
  logic fill_half;
  logic new_fill;
  logic new_pass;
  logic new_cpass;
  logic new_seg;

  assign fill_push = m_fill_valid && m_fill_ready;
  assign seg_push  = m_seg_valid && m_seg_ready;
  assign fill_half = m_fill_data[`ILL_PWB_FD_HALF];
  assign new_fill  = m_fill_valid && !fill_held_reg;
  assign new_pass  = m_pass_valid && !pass_held_reg;
  assign new_cpass = m_cpass_valid && !cpass_held_reg;
  assign new_seg   = m_seg_valid && !seg_held_reg;

  // Rows the accumulator takes for a band of a given height
  function automatic logic fits_accumulator(input logic [`ILL_PWB_PASS_W-1:0] passes_less,
                                            input logic [`ILL_PWB_ROWS_W-1:0] rows);
    logic [ACC_WORDS_W-1:0] words;
    words = ({{`ILL_PWB_ROWS_W{1'b0}}, passes_less} + 1'b1) * (({{`ILL_PWB_PASS_W{1'b0}}, rows} + WORD_ROUND) >> 2);
    return words <= ACC_DEPTH;
  endfunction

  // Track the job, the abort and the outputs held from the last cycle
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      job_running_reg <= 1'b0;
      abort_seen_reg <= 1'b0;
      fill_held_reg <= 1'b0;
      pass_held_reg <= 1'b0;
      cpass_held_reg <= 1'b0;
      seg_held_reg <= 1'b0;
    end else begin
      if (s_job_valid && s_job_ready) begin
        job_running_reg <= 1'b1;
      end else if (job_done) begin
        job_running_reg <= 1'b0;
      end
      if (job_done) begin
        abort_seen_reg <= 1'b0;
      end else if (dma_error && job_running_reg) begin
        abort_seen_reg <= 1'b1;
      end
      fill_held_reg  <= m_fill_valid && !m_fill_ready && !job_flush;
      pass_held_reg  <= m_pass_valid && !m_pass_ready && !job_flush;
      cpass_held_reg <= m_cpass_valid && !m_cpass_ready && !job_flush;
      seg_held_reg   <= m_seg_valid && !m_seg_ready && !job_flush;
    end
  end

  // Track half ownership and fills in flight
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      owned_reg <= 2'b00;
      outstanding_reg <= 2'd0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (fill_push && (fill_half == 1'(half))) begin
          owned_reg[half] <= 1'b1;
        end else if (half_release[half]) begin
          owned_reg[half] <= 1'b0;
        end
      end
      outstanding_reg <= outstanding_reg + {1'b0, fill_push} - {1'b0, fill_done};
    end
  end

  // Output handshakes
  ill_handshake_checker #(
      .DATA_W(`ILL_ADDR_W)
  ) u_desc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_desc_valid),
      .ready(m_desc_ready),
      .data(m_desc_addr)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_FD_W)
  ) u_fill_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_fill_valid),
      .ready(m_fill_ready),
      .data(m_fill_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_PD_W)
  ) u_pass_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_pass_valid),
      .ready(m_pass_ready),
      .data(m_pass_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_PD_W)
  ) u_cpass_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_cpass_valid),
      .ready(m_cpass_ready),
      .data(m_cpass_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_SD_W)
  ) u_seg_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_seg_valid),
      .ready(m_seg_ready),
      .data(m_seg_data)
  );

  // Job start and completion
  one_request :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_job_valid && s_job_ready) |=> !s_job_ready)
  else $error("%m: a second job taken while one runs");

  done_when_running :
  assert property (@(posedge aclk) disable iff (!aresetn) job_done |-> job_running_reg)
  else $error("%m: completion without a running job");

  plan_while_checking :
  assert property (@(posedge aclk) disable iff (!aresetn) plan_valid |-> (job_running_reg && !checking && (plan_rows != '0)))
  else $error("%m: plan reported outside the check or with no rows");

  flush_after_abort :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |-> (abort_seen_reg && $past(
      dma_quiet
  )))
  else $error("%m: flush without an abort or before the DMA is quiet");

  abort_code :
  assert property (@(posedge aclk) disable iff (!aresetn) (job_done && abort_seen_reg) |-> (done_code == `ILL_PWB_CODE_ABORTED))
  else $error("%m: aborted job completed without the abort code");

  // The flush takes one cycle and the record one more, so an aborted job that
  // waits longer once the DMA is quiet has lost its completion.
  abort_completes :
  assert property (@(posedge aclk) disable iff (!aresetn) (abort_seen_reg && dma_quiet) |-> ##[0:2] job_done)
  else $error("%m: aborted job not completed two cycles after the DMA went quiet");

  // Halves: never filled while filled or owned, released only when owned
  fill_into_free_half :
  assert property (@(posedge aclk) disable iff (!aresetn) fill_push |-> (!half_filled[fill_half] && !owned_reg[fill_half]))
  else $error("%m: half %0d filled before its release", fill_half);

  fill_done_bounded :
  assert property (@(posedge aclk) disable iff (!aresetn || job_flush) fill_done |-> ((outstanding_reg != 2'd0) || fill_push))
  else $error("%m: more fills done than issued");

  fills_bounded :
  assert property (@(posedge aclk) disable iff (!aresetn || job_flush) fill_push |-> (outstanding_reg != 2'd2))
  else $error("%m: a third fill in flight");

  release_owned :
  assert property (@(posedge aclk) disable iff (!aresetn || job_flush) (half_release & ~owned_reg) == 2'b00)
  else $error("%m: release of a half that was not filled");

  // Keep the halves of the fills in flight, oldest first. A half is filled for the array only
  // once no fill of it is left in flight.
  logic fill_queue_half[2];
  logic [1:0] fill_slot;
  logic [1:0] filling;

  assign fill_slot = outstanding_reg - {1'b0, fill_done};

  always_ff @(posedge aclk) begin
    if (fill_done) begin
      fill_queue_half[0] <= fill_queue_half[1];
    end
    if (fill_push && !fill_slot[1]) begin
      fill_queue_half[fill_slot[0]] <= fill_half;
    end
  end

  always_comb begin
    filling = 2'b00;
    if (outstanding_reg != 2'd0) begin
      filling[fill_queue_half[0]] = 1'b1;
    end
    if (outstanding_reg == 2'd2) begin
      filling[fill_queue_half[1]] = 1'b1;
    end
  end

  filled_half_complete :
  assert property (@(posedge aclk) disable iff (!aresetn || job_flush) (half_filled & filling) == 2'b00)
  else $error("%m: half filled for the array while its fill is in flight");

  // Nothing new after an abort
  no_fill_after_abort :
  assert property (@(posedge aclk) disable iff (!aresetn) !(abort_seen_reg && new_fill))
  else $error("%m: fill issued after the abort");

  no_pass_after_abort :
  assert property (@(posedge aclk) disable iff (!aresetn) !(abort_seen_reg && (new_pass || new_cpass)))
  else $error("%m: pass issued after the abort");

  no_seg_after_abort :
  assert property (@(posedge aclk) disable iff (!aresetn) !(abort_seen_reg && new_seg))
  else $error("%m: segment issued after the abort");

  // Bands meet the accumulator limit and cover the rows
  plan_accumulator :
  assert property (@(posedge aclk) disable iff (!aresetn) (plan_closing && (plan_good != '0)) |-> fits_accumulator(
      pass_last, plan_good
  ))
  else $error("%m: band of %0d rows exceeds the accumulator", plan_good);

  // Passes in band, angle and pass order on both pass outputs
  logic stream_push[STREAMS];
  logic [`ILL_PWB_PD_W-1:0] stream_data[STREAMS];

  assign stream_push[0] = m_pass_valid && m_pass_ready;
  assign stream_push[1] = m_cpass_valid && m_cpass_ready;
  assign stream_data[0] = m_pass_data;
  assign stream_data[1] = m_cpass_data;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic started_reg;
    logic ended_reg;
    logic [`ILL_PWB_ANGLE_W-1:0] angle_reg;
    logic [`ILL_PWB_PASS_W-1:0] pass_reg;
    logic [`ILL_PWB_ROW_W-1:0] row0_reg;
    logic [`ILL_PWB_ROWS_W-1:0] rows_reg;
    logic [`ILL_PWB_KIDX_W-1:0] klo_reg;
    logic half_reg;
    logic half_last_reg;
    logic last_angle_reg;

    // The transmit terms, row_a and position are checked by the tests.
    // verilator lint_off UNUSEDSIGNAL
    logic [`ILL_PWB_PD_W-1:0] data;
    // verilator lint_on UNUSEDSIGNAL
    logic half_last;
    logic first_angle;
    logic last_angle;
    logic [`ILL_PWB_PASS_W-1:0] pass;
    logic [`ILL_PWB_ROW_W-1:0] row0;
    logic [`ILL_PWB_ROWS_W-1:0] rows;
    logic [`ILL_PWB_ROW_W:0] band_end;
    logic [`ILL_PWB_ANGLE_W-1:0] angle;
    logic signed [`ILL_PWB_KIDX_W-1:0] klo;

    assign data = stream_data[stream];
    assign half_last = data[`ILL_PWB_PD_HALF_LAST];
    assign first_angle = data[`ILL_PWB_PD_FIRST_ANGLE];
    assign last_angle = data[`ILL_PWB_PD_LAST_ANGLE];
    assign pass = data[`ILL_PWB_PD_PASS];
    assign row0 = data[`ILL_PWB_PD_ROW0];
    assign rows = data[`ILL_PWB_PD_ROWS];
    assign band_end = row0 + rows - 1'b1;
    assign klo = data[`ILL_PWB_PD_KLO];

    // Angle of this pass from the one before
    always_comb begin
      if (!started_reg) begin
        angle = '0;
      end else if (half_last_reg) begin
        angle = last_angle_reg ? '0 : angle_reg + 1'b1;
      end else begin
        angle = angle_reg;
      end
    end

    // Remember the last pass of the stream
    always_ff @(posedge aclk) begin
      if (!aresetn || job_flush || job_done) begin
        started_reg <= 1'b0;
        ended_reg   <= 1'b0;
      end else if (stream_push[stream]) begin
        started_reg <= 1'b1;
        ended_reg   <= data[`ILL_PWB_PD_JOB_LAST];
      end
    end

    always_ff @(posedge aclk) begin
      if (stream_push[stream]) begin
        angle_reg <= angle;
        pass_reg <= pass;
        row0_reg <= row0;
        rows_reg <= rows;
        klo_reg <= data[`ILL_PWB_PD_KLO];
        half_reg <= data[`ILL_PWB_PD_HALF];
        half_last_reg <= half_last;
        last_angle_reg <= last_angle;
      end
    end

    pass_index :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> ((started_reg && !half_last_reg) ? (pass == pass_reg + 1'b1) : (pass == '0)))
    else $error("%m: pass %0d out of order", pass);

    pass_last_flag :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> (half_last == (pass == pass_last)))
    else $error("%m: half-last flag on pass %0d", pass);

    half_start :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> ((klo >= 0) && (klo[SAMPLE_BITS-1:0] == '0)))
    else $error("%m: half starts at sample %0d, below sample 0 or inside a word", klo);

    first_band :
    assert property (@(posedge aclk) disable iff (!aresetn) (stream_push[stream] && !started_reg) |-> (first_angle && (row0 == row_first)))
    else $error("%m: job does not start at the first row and angle");

    same_band_angle :
    assert property (@(posedge aclk) disable iff (!aresetn) (stream_push[stream] && started_reg && !half_last_reg) |-> ((row0 == row0_reg) && (rows == rows_reg) && (data[`ILL_PWB_PD_KLO] == klo_reg) && (data[`ILL_PWB_PD_HALF] == half_reg) && (last_angle == last_angle_reg)))
    else $error("%m: band or angle changed inside a half");

    next_angle :
    assert property (@(posedge aclk) disable iff (!aresetn) (stream_push[stream] && started_reg && half_last_reg) |-> ((data[`ILL_PWB_PD_HALF] != half_reg) && (last_angle_reg ? (row0 == row0_reg + rows_reg) : ((row0 == row0_reg) && (rows == rows_reg)))))
    else $error("%m: angle or band out of order");

    angle_flags :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> ((first_angle == (angle == '0)) && (last_angle == (angle == angle_last))))
    else $error("%m: angle flags wrong for angle %0d", angle);

    band_rows :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> ((rows != '0) && (band_end <= {1'b0, row_last}) && fits_accumulator(
        pass_last, rows
    )))
    else
      $error(
          "%m: band of %0d rows from row %0d is empty, too long or beyond the last row", rows, row0
      );

    job_last_flag :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> (data[`ILL_PWB_PD_JOB_LAST] == (half_last && last_angle && (band_end == {1'b0, row_last}))))
    else $error("%m: job-last flag out of place");

    nothing_after_last :
    assert property (@(posedge aclk) disable iff (!aresetn) stream_push[stream] |-> !ended_reg)
    else $error("%m: pass after the job's last pass");
  end

  // Segments end with the job's last one
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush || job_done) begin
      seg_last_seen_reg <= 1'b0;
    end else if (seg_push && m_seg_data[`ILL_PWB_SD_JOB_LAST]) begin
      seg_last_seen_reg <= 1'b1;
    end
  end

  seg_after_last :
  assert property (@(posedge aclk) disable iff (!aresetn) seg_push |-> !seg_last_seen_reg)
  else $error("%m: segment after the job's last segment");

  out_done_after_last :
  assert property (@(posedge aclk) disable iff (!aresetn) out_done |-> seg_last_seen_reg)
  else $error("%m: output done before the last segment");

endmodule
