// Tile buffer ownership proof harness

`include "ill_ste_defs.vh"

module ill_ste_tile_own_formal #(
    parameter int BMODE = 0
) (
    input logic aclk,
    input logic aresetn,
    input logic flush,
    input logic issue_enable,
    input logic stall_next,

    // Job constants and closed tiles
    input logic [`ILL_ADDR_W-1:0] frame_a,
    input logic [`ILL_ADDR_W-1:0] frame_b,
    input logic [`ILL_STRIDE_W-1:0] stride,
    input logic [`ILL_SAMPLES_W-1:0] frame_samples,
    input logic [`ILL_DLOG_W-1:0] level_dlog,
    input logic [`ILL_MEAN_W-1:0] mean_window,
    input logic s_tile_valid,
    input logic [$clog2(`ILL_TILE_MAX_KERNELS+1)-1:0] s_tile_count,
    input logic [`ILL_SAMPLES_W-1:0] s_tile_ref_start,
    input logic [`ILL_PITCH_W-1:0] s_tile_ref_pitch,
    input logic [`ILL_LINES_W-1:0] s_tile_ref_line,
    input logic [`ILL_LINES_W-1:0] s_tile_ref_lines,
    input logic [`ILL_SAMPLES_W-1:0] s_tile_search_start,
    input logic [`ILL_PITCH_W-1:0] s_tile_search_pitch,
    input logic [`ILL_LINES_W-1:0] s_tile_search_line,
    input logic [`ILL_LINES_W-1:0] s_tile_search_lines,
    input logic m_rd_desc_ready,

    // Free choices of the fill and descriptor models
    input logic fill_accept,
    input logic fill_write,
    input logic fill_finish,
    input logic kdesc_present,
    input logic [`ILL_KD_W-1:0] kdesc_fields
);

  localparam int COUNT_W = $clog2(`ILL_TILE_MAX_KERNELS + 1);
  localparam int KERNELS_MAX = 2;

  // Fetch: the half allocator
  logic s_tile_ready;
  logic tile_release;
  logic tile_release_half;
  logic m_rd_desc_valid;
  logic [`ILL_RDD_W-1:0] m_rd_desc_data;
  logic m_fill_desc_valid;
  logic m_fill_desc_ready;
  logic [`ILL_FILL_W-1:0] m_fill_desc_data;
  logic m_issued_valid;
  logic m_issued_ready;
  logic m_issued_half;
  logic [COUNT_W-1:0] m_issued_count;
  logic [`ILL_SAMPLES_W-1:0] m_issued_ref_start;
  logic [`ILL_PITCH_W-1:0] m_issued_ref_pitch;
  logic [`ILL_LINES_W-1:0] m_issued_ref_line;
  logic [`ILL_SAMPLES_W-1:0] m_issued_search_start;
  logic [`ILL_PITCH_W-1:0] m_issued_search_pitch;
  logic [`ILL_LINES_W-1:0] m_issued_search_line;

  ill_ste_seq_fetch #(
      .BMODE(BMODE)
  ) u_fetch (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .issue_enable(issue_enable),
      .frame_a(frame_a),
      .frame_b(frame_b),
      .stride(stride),
      .frame_samples(frame_samples),
      .level_dlog(level_dlog),
      .mean_window(mean_window),
      .s_tile_valid(s_tile_valid),
      .s_tile_ready(s_tile_ready),
      .s_tile_count(s_tile_count),
      .s_tile_ref_start(s_tile_ref_start),
      .s_tile_ref_pitch(s_tile_ref_pitch),
      .s_tile_ref_line(s_tile_ref_line),
      .s_tile_ref_lines(s_tile_ref_lines),
      .s_tile_search_start(s_tile_search_start),
      .s_tile_search_pitch(s_tile_search_pitch),
      .s_tile_search_line(s_tile_search_line),
      .s_tile_search_lines(s_tile_search_lines),
      .tile_release(tile_release),
      .tile_release_half(tile_release_half),
      .m_rd_desc_valid(m_rd_desc_valid),
      .m_rd_desc_ready(m_rd_desc_ready),
      .m_rd_desc_data(m_rd_desc_data),
      .m_fill_desc_valid(m_fill_desc_valid),
      .m_fill_desc_ready(m_fill_desc_ready),
      .m_fill_desc_data(m_fill_desc_data),
      .m_issued_valid(m_issued_valid),
      .m_issued_ready(m_issued_ready),
      .m_issued_half(m_issued_half),
      .m_issued_count(m_issued_count),
      .m_issued_ref_start(m_issued_ref_start),
      .m_issued_ref_pitch(m_issued_ref_pitch),
      .m_issued_ref_line(m_issued_ref_line),
      .m_issued_search_start(m_issued_search_start),
      .m_issued_search_pitch(m_issued_search_pitch),
      .m_issued_search_line(m_issued_search_line)
  );

  // Fill model: the pyramid writer takes fills in order, writes the half of the one at its head
  // and reports it done
  localparam int FILL_DEPTH = 2;

  logic [1:0] fill_count;
  logic fill_half[FILL_DEPTH];
  logic fill_search[FILL_DEPTH];
  logic fill_take;
  logic fill_done;
  logic fill_done_half;
  logic fill_done_search;
  logic tile_wr_valid;
  logic tile_wr_half;

  assign m_fill_desc_ready = fill_accept && (fill_count != 2'(FILL_DEPTH));
  assign fill_take = m_fill_desc_valid && m_fill_desc_ready;
  assign tile_wr_valid = fill_write && (fill_count != '0) && !flush;
  assign tile_wr_half = fill_half[0];
  assign fill_done = fill_finish && !fill_write && (fill_count != '0) && !flush;
  assign fill_done_half = fill_half[0];
  assign fill_done_search = fill_search[0];

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      fill_count <= '0;
    end else begin
      fill_count <= fill_count + 2'(fill_take) - 2'(fill_done);
      if (fill_done) begin
        fill_half[0]   <= fill_half[1];
        fill_search[0] <= fill_search[1];
      end
      if (fill_take) begin
        fill_half[fill_count-2'(fill_done)] <= m_fill_desc_data[`ILL_FILL_HALF];
        fill_search[fill_count-2'(fill_done)] <= m_fill_desc_data[`ILL_FILL_SEARCH];
      end
    end
  end

  // Descriptor model: the kernel descriptor stage keeps the issued tiles in order and passes a
  // tile's kernels on only once both its fills are done, as its own checker requires
  localparam int ISSUED_DEPTH = 2;

  logic [1:0] issued_count;
  logic issued_half[ISSUED_DEPTH];
  logic [1:0] issued_kernels[ISSUED_DEPTH];
  logic [1:0] ref_done;
  logic [1:0] search_done;
  logic emitting;
  logic emit_half;
  logic [1:0] emit_left;
  logic issued_pop;
  logic kdesc_valid;
  logic kdesc_ready;
  logic kdesc_take;
  logic [`ILL_KD_W-1:0] kdesc_data;

  assign m_issued_ready = (issued_count != 2'(ISSUED_DEPTH));
  assign issued_pop = !emitting && (issued_count != '0) && ref_done[issued_half[0]] && search_done[issued_half[0]];
  assign kdesc_valid = emitting && kdesc_present;
  assign kdesc_take = kdesc_valid && kdesc_ready;

  always_comb begin
    kdesc_data = kdesc_fields;
    kdesc_data[`ILL_KD_HALF] = emit_half;
    kdesc_data[`ILL_KD_TILE_LAST] = (emit_left == 2'd1);
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      issued_count <= '0;
      ref_done <= 2'b00;
      search_done <= 2'b00;
      emitting <= 1'b0;
    end else begin
      issued_count <= issued_count + 2'(m_issued_valid && m_issued_ready) - 2'(issued_pop);
      if (issued_pop) begin
        issued_half[0] <= issued_half[1];
        issued_kernels[0] <= issued_kernels[1];
      end
      if (m_issued_valid && m_issued_ready) begin
        issued_half[issued_count-2'(issued_pop)] <= m_issued_half;
        issued_kernels[issued_count-2'(issued_pop)] <= 2'(m_issued_count);
      end
      if (issued_pop) begin
        ref_done[issued_half[0]] <= 1'b0;
        search_done[issued_half[0]] <= 1'b0;
      end
      if (fill_done && !fill_done_search) begin
        ref_done[fill_done_half] <= 1'b1;
      end
      if (fill_done && fill_done_search) begin
        search_done[fill_done_half] <= 1'b1;
      end
      if (issued_pop) begin
        emitting <= 1'b1;
        emit_half <= issued_half[0];
        emit_left <= issued_kernels[0];
      end else if (kdesc_take) begin
        emit_left <= emit_left - 1'b1;
        if (emit_left == 2'd1) begin
          emitting <= 1'b0;
        end
      end
    end
  end

  // Correlation array walk: the reads and the release
  logic tile_rd_valid;
  logic tile_rd_advance;
  logic tile_rd_half;
  logic [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr;
  logic [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr;
  logic beat_valid;
  logic beat_group_first;
  logic beat_group_last;
  logic beat_kernel_first;
  logic [$clog2(`ILL_WORD_SAMPLES)-1:0] beat_count;
  logic [$clog2(`ILL_WORD_SAMPLES)-1:0] beat_search_offset;
  logic [$clog2(`ILL_WORD_SAMPLES)-1:0] beat_ref_offset;
  logic [`ILL_GH_W-1:0] beat_header;
  logic [`ILL_KS_W-1:0] beat_kernel;

  ill_ste_corr_ctrl u_ctrl (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(flush),
      .stall_next(stall_next),
      .s_kdesc_valid(kdesc_valid),
      .s_kdesc_ready(kdesc_ready),
      .s_kdesc_data(kdesc_data),
      .tile_rd_valid(tile_rd_valid),
      .tile_rd_advance(tile_rd_advance),
      .tile_rd_half(tile_rd_half),
      .tile_rd_search_addr(tile_rd_search_addr),
      .tile_rd_ref_addr(tile_rd_ref_addr),
      .beat_valid(beat_valid),
      .beat_group_first(beat_group_first),
      .beat_group_last(beat_group_last),
      .beat_kernel_first(beat_kernel_first),
      .beat_count(beat_count),
      .beat_search_offset(beat_search_offset),
      .beat_ref_offset(beat_ref_offset),
      .beat_header(beat_header),
      .beat_kernel(beat_kernel),
      .tile_release(tile_release),
      .tile_release_half(tile_release_half)
  );

  // Start in reset. Tiles hold one or two kernels of short walks.
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  logic [`ILL_LAG_A_W-1:0] lag_a_span;
  logic [`ILL_LAG_L_W-1:0] lag_l_span;

  assign lag_a_span = kdesc_fields[`ILL_KD_A_HI] - kdesc_fields[`ILL_KD_A_LO];
  assign lag_l_span = kdesc_fields[`ILL_KD_L_HI] - kdesc_fields[`ILL_KD_L_LO];

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!s_tile_valid || ((s_tile_count != '0) && (int'(s_tile_count) <= KERNELS_MAX)));
      assume ((kdesc_fields[`ILL_KD_KA] >= 9'd8) && (kdesc_fields[`ILL_KD_KA] <= 9'd32));
      assume ((kdesc_fields[`ILL_KD_KL] != '0) && (kdesc_fields[`ILL_KD_KL] <= 4'd2));
      assume (lag_a_span < 8'd32);
      assume (lag_l_span <= 5'd1);
    end
  end

  // Ownership seen at the interfaces. The fill holds a half from its reference descriptor to
  // the search fill's completion, and the array from the tile's first kernel to the release.
  logic [1:0] fill_owns;
  logic [1:0] array_owns;
  logic [1:0] released;
  logic read_waiting;
  logic read_waiting_half;
  logic read_take;

  assign read_take = tile_rd_valid && tile_rd_advance;

  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      fill_owns <= 2'b00;
      array_owns <= 2'b00;
      released <= 2'b00;
    end else begin
      if (m_fill_desc_valid && !m_fill_desc_data[`ILL_FILL_SEARCH]) begin
        fill_owns[m_fill_desc_data[`ILL_FILL_HALF]] <= 1'b1;
      end
      if (fill_done && fill_done_search) begin
        fill_owns[fill_done_half] <= 1'b0;
      end
      if (issued_pop) begin
        array_owns[issued_half[0]] <= 1'b1;
        released[issued_half[0]] <= 1'b0;
      end
      if (tile_release) begin
        array_owns[tile_release_half] <= 1'b0;
        released[tile_release_half] <= 1'b1;
      end
    end
  end

  // Words of a read wait on the bank outputs until the next advancing edge. The flush clears the
  // array's stage valids, so words still waiting then are never used.
  always_ff @(posedge aclk) begin
    if (!aresetn || flush) begin
      read_waiting <= 1'b0;
    end else if (tile_rd_advance) begin
      read_waiting <= tile_rd_valid;
      read_waiting_half <= tile_rd_half;
    end
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      one_owner : assert ((fill_owns & array_owns) == 2'b00);
      write_to_fill_half : assert (!tile_wr_valid || (fill_owns[tile_wr_half] && !array_owns[tile_wr_half]));
      read_of_array_half : assert (!read_take || (array_owns[tile_rd_half] && !fill_owns[tile_rd_half]));
      no_write_under_read : assert (!(tile_wr_valid && read_take) || (tile_wr_half != tile_rd_half));
      no_write_under_waiting_read : assert (!(tile_wr_valid && read_waiting) || (tile_wr_half != read_waiting_half));
      release_after_last_word : assert (!tile_release || !(read_waiting && (read_waiting_half == tile_release_half)));
      release_of_array_half : assert (!tile_release || array_owns[tile_release_half]);
      no_read_after_release : assert (!read_take || !released[tile_rd_half]);
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      fill_beside_reads : cover (tile_wr_valid && read_take && (tile_wr_half != tile_rd_half));
      release_in_stall : cover (tile_release && !tile_rd_advance);
      both_halves_busy : cover ((fill_owns != 2'b00) && (array_owns != 2'b00));
    end
  end

endmodule
