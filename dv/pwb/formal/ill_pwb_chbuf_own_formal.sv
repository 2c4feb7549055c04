// Channel buffer ownership proof harness

`include "ill_pwb_defs.vh"

module ill_pwb_chbuf_own_formal (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic job_start,
    input logic halt,

    // Job fields and band plan entries
    input logic q2,
    input logic [`ILL_PWB_PITCH_W-1:0] pitch,
    input logic [`ILL_PWB_XPOS_W-1:0] x_first,
    input logic [`ILL_PWB_COLUMN_W-1:0] column_last,
    input logic [`ILL_PWB_PASS_W-1:0] pass_last,
    input logic [`ILL_PWB_ROW_W-1:0] job_row_first,
    input logic [`ILL_PWB_SAMPLES_W-1:0] samples,
    input logic [`ILL_ADDR_W-1:0] ch_base,
    input logic [`ILL_PWB_LSTRIDE_W-1:0] line_stride,
    input logic [`ILL_PWB_ASTRIDE_W-1:0] angle_stride,
    input logic [`ILL_ADDR_W-1:0] out_base,
    input logic [`ILL_PWB_LSTRIDE_W-1:0] out_stride,
    input logic [`ILL_PWB_ANGLE_BUS_W-1:0] angle_fields,
    input logic s_entry_valid,
    input logic [`ILL_PWB_PE_W-1:0] s_entry_data,
    input logic m_cpass_ready,
    input logic m_seg_ready,

    // Tap array inputs that the read side does not follow
    input logic [`ILL_PWB_CFG_W-1:0] cfg,
    input logic [`ILL_PWB_APOD_W-1:0] cfg_apod,
    input logic [`ILL_PWB_POS_W-1:0] row_base0,
    input logic [`ILL_PWB_POS_W-1:0] row_base1,
    input logic [`ILL_PWB_GENERATORS*`ILL_PWB_RX64_W-1:0] row_rx,
    input logic [`ILL_PWB_GENERATORS*`ILL_PWB_WEIGHT_W-1:0] row_weight,
    input logic row_lane1,
    input logic [`ILL_PWB_BANKS*`ILL_PWB_WORD_W-1:0] rd_data,
    input logic m_sum_ready,

    // Free choices of the DMA and delay generator models
    input logic fill_accept,
    input logic fill_write,
    input logic fill_finish,
    input logic pass_accept,
    input logic row_offer,
    input logic row_last
);

  localparam int FILL_DEPTH = 2;
  localparam int PASS_DEPTH = 2;

  // Sequencer: fill, pass and segment issue with the half ownership
  logic s_entry_ready;
  logic m_fill_valid;
  logic m_fill_ready;
  logic [`ILL_PWB_FD_W-1:0] m_fill_data;
  logic fill_done;
  logic [1:0] half_filled;
  logic [1:0] half_release;
  logic count_fill;
  logic m_pass_valid;
  logic m_pass_ready;
  logic [`ILL_PWB_PD_W-1:0] m_pass_data;
  logic m_cpass_valid;
  logic [`ILL_PWB_PD_W-1:0] m_cpass_data;
  logic m_seg_valid;
  logic [`ILL_PWB_SD_W-1:0] m_seg_data;

  ill_pwb_seq_order u_order (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush || job_start),
      .halt(halt),
      .q2(q2),
      .pitch(pitch),
      .x_first(x_first),
      .column_last(column_last),
      .pass_last(pass_last),
      .row_first(job_row_first),
      .samples(samples),
      .ch_base(ch_base),
      .line_stride(line_stride),
      .angle_stride(angle_stride),
      .out_base(out_base),
      .out_stride(out_stride),
      .angle_fields(angle_fields),
      .s_entry_valid(s_entry_valid),
      .s_entry_ready(s_entry_ready),
      .s_entry_data(s_entry_data),
      .m_fill_valid(m_fill_valid),
      .m_fill_ready(m_fill_ready),
      .m_fill_data(m_fill_data),
      .fill_done(fill_done),
      .half_filled(half_filled),
      .half_release(half_release),
      .count_fill(count_fill),
      .m_pass_valid(m_pass_valid),
      .m_pass_ready(m_pass_ready),
      .m_pass_data(m_pass_data),
      .m_cpass_valid(m_cpass_valid),
      .m_cpass_ready(m_cpass_ready),
      .m_cpass_data(m_cpass_data),
      .m_seg_valid(m_seg_valid),
      .m_seg_ready(m_seg_ready),
      .m_seg_data(m_seg_data)
  );

  // DMA model: fills complete in order, and every word written belongs to the oldest fill that
  // is not yet done
  logic [1:0] fill_count;
  logic fill_half[FILL_DEPTH];
  logic fill_take;
  logic fill_head_half;
  logic chw_valid;
  logic chw_half;

  assign m_fill_ready = fill_accept && (fill_count != 2'(FILL_DEPTH));
  assign fill_take = m_fill_valid && m_fill_ready;
  assign fill_done = fill_finish && (fill_count != '0);
  assign fill_head_half = fill_half[0];
  assign chw_valid = fill_write && (fill_done ? (fill_count == 2'd2) : (fill_count != '0));
  assign chw_half = fill_done ? fill_half[1] : fill_half[0];

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush || job_start) begin
      fill_count <= '0;
    end else begin
      fill_count <= fill_count + 2'(fill_take) - 2'(fill_done);
      if (fill_done) begin
        fill_half[0] <= fill_half[1];
      end
      if (fill_take) begin
        fill_half[fill_count-2'(fill_done)] <= m_fill_data[`ILL_PWB_FD_HALF];
      end
    end
  end

  // Delay generator model: passes taken in order, each sent on as rows from its first to its
  // last, with the pass's half and half-last flag
  logic [1:0] pass_count;
  logic pass_half[PASS_DEPTH];
  logic pass_half_last[PASS_DEPTH];
  logic pass_take;
  logic pass_started;
  logic row_valid;
  logic row_ready;
  logic row_take;
  logic row_first;
  logic row_held;
  logic row_held_last;

  assign m_pass_ready = pass_accept && (pass_count != 2'(PASS_DEPTH));
  assign pass_take = m_pass_valid && m_pass_ready;
  assign row_valid = row_offer && (pass_count != '0);
  assign row_take = row_valid && row_ready;
  assign row_first = !pass_started;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pass_count <= '0;
      pass_started <= 1'b0;
      row_held <= 1'b0;
    end else begin
      pass_count <= pass_count + 2'(pass_take) - 2'(row_take && row_last);
      if (row_take && row_last) begin
        pass_half[0] <= pass_half[1];
        pass_half_last[0] <= pass_half_last[1];
      end
      if (pass_take) begin
        pass_half[pass_count-2'(row_take&&row_last)] <= m_pass_data[`ILL_PWB_PD_HALF];
        pass_half_last[pass_count-2'(row_take&&row_last)] <= m_pass_data[`ILL_PWB_PD_HALF_LAST];
      end
      if (row_take) begin
        pass_started <= !row_last;
      end
      row_held <= row_valid && !row_ready;
      row_held_last <= row_last;
    end
  end

  // Tap array. The script cuts its track, window, tap and tree instances, its output queue's
  // room and its banks' pointers to free values, so every fetch pattern of the windows is covered.
  logic rd_half;
  logic [`ILL_PWB_BANKS-1:0] rd_en;
  logic [`ILL_PWB_BANKS*`ILL_PWB_BANK_ADDR_W-1:0] rd_addr;
  logic m_sum_valid;
  logic [`ILL_PWB_LANE_SUM_W-1:0] m_sum0;
  logic [`ILL_PWB_LANE_SUM_W-1:0] m_sum1;
  logic m_sum_last;
  logic count_busy;
  logic count_start;
  logic count_stall;

  ill_pwb_taps u_taps (
      .aclk(aclk),
      .aresetn(aresetn),
      .cfg(cfg),
      .cfg_apod(cfg_apod),
      .job_flush(job_flush),
      .s_row_valid(row_valid),
      .s_row_ready(row_ready),
      .s_row_base0(row_base0),
      .s_row_base1(row_base1),
      .s_row_rx(row_rx),
      .s_row_weight(row_weight),
      .s_row_first(row_first),
      .s_row_last(row_last),
      .s_row_half(pass_half[0]),
      .s_row_half_last(pass_half_last[0]),
      .s_row_lane1(row_lane1),
      .half_filled(half_filled),
      .half_release(half_release),
      .rd_half(rd_half),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .m_sum_valid(m_sum_valid),
      .m_sum_ready(m_sum_ready),
      .m_sum0(m_sum0),
      .m_sum1(m_sum1),
      .m_sum_last(m_sum_last),
      .count_busy(count_busy),
      .count_start(count_start),
      .count_stall(count_stall)
  );

  // Ownership seen at the interfaces. The fill holds a half from the DMA's acceptance of its
  // descriptor to its fill_done, and the array from that fill_done to the half's release.
  logic [1:0] fill_owns;
  logic [1:0] array_owns;
  logic [1:0] fill_mask;
  logic [1:0] done_mask;
  logic [1:0] released;
  logic read_any;
  logic read_waiting;
  logic read_waiting_half;

  assign fill_mask = fill_take ? (2'b01 << m_fill_data[`ILL_PWB_FD_HALF]) : 2'b00;
  assign done_mask = fill_done ? (2'b01 << fill_head_half) : 2'b00;
  assign read_any = (rd_en != '0);

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush || job_start) begin
      fill_owns  <= 2'b00;
      array_owns <= 2'b00;
      released   <= 2'b00;
    end else begin
      fill_owns  <= (fill_owns & ~done_mask) | fill_mask;
      array_owns <= (array_owns & ~half_release) | done_mask;
      released   <= released | half_release;
    end
  end

  // Words read wait one cycle on the bank outputs
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      read_waiting <= 1'b0;
    end else begin
      read_waiting <= read_any;
      read_waiting_half <= rd_half;
    end
  end

  // Count the rows the array holds, from their transfer to the busy strobe a cycle after they
  // leave the window stage
  logic [2:0] rows_held;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      rows_held <= '0;
    end else begin
      rows_held <= rows_held + 3'(row_take) - 3'(count_busy);
    end
  end

  // Start in reset. A new job clears the sequencer alone, and only once every half is free and
  // every pass has left the array, because the previous job completed or was flushed.
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume (!job_start || ((fill_owns == 2'b00) && (array_owns == 2'b00) && !m_pass_valid && (pass_count == '0) && (rows_held == '0)));
      assume (!row_held || (row_offer && (row_last == row_held_last)));
    end
  end

  // Hold the plan entry until it is taken
  logic entry_held;
  logic [`ILL_PWB_PE_W-1:0] entry_held_data;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush || job_start) begin
      entry_held <= 1'b0;
    end else begin
      entry_held <= s_entry_valid && !s_entry_ready;
      entry_held_data <= s_entry_data;
    end
  end

  always_comb begin
    if (aresetn && entry_held) begin
      assume (s_entry_valid && (s_entry_data == entry_held_data));
    end
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      fills_within_halves : assert (!m_fill_valid || (fill_count != 2'(FILL_DEPTH)));
      one_owner : assert ((fill_owns & array_owns) == 2'b00);
      filled_is_array_owned : assert (half_filled == array_owns);
      release_of_filled_half : assert ((half_release & ~array_owns) == 2'b00);
      write_after_release : assert (!chw_valid || !array_owns[chw_half]);
      no_write_under_read : assert (!(chw_valid && read_any) || (chw_half != rd_half));
      no_write_after_read : assert (!(chw_valid && read_waiting) || (chw_half != read_waiting_half));
      read_after_fill : assert (!read_any || (array_owns[rd_half] && !fill_owns[rd_half]));
      no_read_at_release : assert (!read_any || !half_release[rd_half]);
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      fill_beside_reads : cover (chw_valid && read_any && (chw_half != rd_half));
      read_after_refill : cover (read_any && released[rd_half]);
      release_beside_filled : cover ((half_release != 2'b00) && ((half_filled & ~half_release) != 2'b00));
    end
  end

endmodule
