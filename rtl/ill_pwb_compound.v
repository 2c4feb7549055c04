// Beamformer compounder

`include "ill_pwb_defs.vh"

module ill_pwb_compound (
    input wire aclk,
    input wire aresetn,

    // Only the round and shift fields of the job configuration apply here, and
    // the apodization table is taken like every datapath unit's.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_CFG_W-1:0] cfg,
    input wire [`ILL_PWB_APOD_W-1:0] cfg_apod,
    // verilator lint_on UNUSEDSIGNAL
    input wire job_flush,

    // Pass descriptors. The compounder reads the pass index, rows and flags.
    input wire s_cpass_valid,
    output wire s_cpass_ready,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_PD_W-1:0] s_cpass_data,
    // verilator lint_on UNUSEDSIGNAL

    // Lane sums, one row a transfer
    input wire s_sum_valid,
    output wire s_sum_ready,
    input wire [`ILL_PWB_LANE_SUM_W-1:0] s_sum0,
    input wire [`ILL_PWB_LANE_SUM_W-1:0] s_sum1,
    input wire s_sum_last,

    // Pixels, one handshake per lane
    output wire [`ILL_PWB_LANES-1:0] m_pix_valid,
    input wire [`ILL_PWB_LANES-1:0] m_pix_ready,
    output wire [`ILL_PWB_LANES*`ILL_PWB_OUT_W-1:0] m_pix_data,

    output wire [`ILL_PWB_SATURATED_W-1:0] saturated
);

  localparam LANES = `ILL_PWB_LANES;
  localparam SUM_W = `ILL_PWB_LANE_SUM_W;
  localparam ACC_W = `ILL_PWB_ACC_W;
  localparam OUT_W = `ILL_PWB_OUT_W;
  localparam WORD_ROWS = `ILL_PWB_ACC_ROWS;
  localparam WORD_W = `ILL_PWB_ACC_WORD_W;
  localparam BANK_DEPTH = `ILL_PWB_ACC_DEPTH;
  localparam ADDR_W = `ILL_PWB_ACC_ADDR_W;
  localparam PASS_W = `ILL_PWB_PASS_W;
  localparam ROWS_W = `ILL_PWB_ROWS_W;
  localparam ROUND_W = `ILL_PWB_ROUND_W;
  localparam SHIFT_W = `ILL_PWB_SHIFT_W;
  localparam SATURATED_W = `ILL_PWB_SATURATED_W;
  localparam ANGLE_SHIFT_BASE = `ILL_PWB_ANGLE_SHIFT_BASE;

  // Each bank is three 32-bit slices of the word, so every slice maps to
  // four 2048-word macros.
  localparam SLICE_W = 32;
  localparam SLICES = WORD_W / SLICE_W;

  localparam SLOT_W = $clog2(WORD_ROWS);
  localparam [SLOT_W-1:0] SLOT_LAST = {SLOT_W{1'b1}};
  localparam [ROWS_W-1:0] ROWS_PER_WORD = WORD_ROWS;
  localparam BIASED_W = SUM_W + 1;
  localparam SCALED_W = ACC_W + 1;
  localparam SWEEP_W = ADDR_W + 1;
  localparam [BIASED_W-1:0] BIASED_ONE = 1;
  localparam [SCALED_W-1:0] SCALED_ONE = 1;

  // Words between the read and the accumulate stage
  localparam ENTRY_DEPTH = 4;
  localparam ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam [ENTRY_COUNT_W:0] ENTRY_LIMIT = ENTRY_DEPTH;

  // Words issued and not yet retired: the queue and the read in flight hold
  // at most ENTRY_DEPTH, and the accumulate stage one more
  localparam PENDING_W = $clog2(ENTRY_DEPTH + 2);

  // Pass fields kept by the compounder
  localparam PF_INDEX = 0;
  localparam PF_ROWS = PF_INDEX + PASS_W;
  localparam PF_LANE1 = PF_ROWS + ROWS_W;
  localparam PF_FIRST = PF_LANE1 + 1;
  localparam PF_LAST = PF_FIRST + 1;
  localparam PF_SWEEP_END = PF_LAST + 1;
  localparam PF_W = PF_SWEEP_END + 1;

  // Word queue entry fields
  localparam EF_ADDR = 0;
  localparam EF_FIRST = EF_ADDR + ADDR_W;
  localparam EF_LAST = EF_FIRST + 1;
  localparam EF_LANE1 = EF_LAST + 1;
  localparam EF_DATA = EF_LANE1 + 1;
  localparam EF_W = EF_DATA + LANES * WORD_W;

  // Lane sum fields
  localparam SF_SUM0 = 0;
  localparam SF_SUM1 = SF_SUM0 + SUM_W;
  localparam SF_LAST = SF_SUM1 + SUM_W;
  localparam SF_W = SF_LAST + 1;

  // Track job boundaries
  reg  job_open_reg;

  wire cpass_take = s_cpass_valid && s_cpass_ready;
  wire job_start = cpass_take && !job_open_reg;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      job_open_reg <= 1'b0;
    end else if (cpass_take) begin
      job_open_reg <= !s_cpass_data[`ILL_PWB_PD_JOB_LAST];
    end
  end

  // Take the kept pass fields through a slice
  wire [PF_W-1:0] cpass_fields = {
    s_cpass_data[`ILL_PWB_PD_HALF_LAST],
    s_cpass_data[`ILL_PWB_PD_LAST_ANGLE],
    s_cpass_data[`ILL_PWB_PD_FIRST_ANGLE],
    s_cpass_data[`ILL_PWB_PD_LANE1],
    s_cpass_data[`ILL_PWB_PD_ROWS],
    s_cpass_data[`ILL_PWB_PD_PASS]
  };
  wire next_pass_valid;
  wire next_pass_take;
  wire [PF_W-1:0] next_pass;

  ill_skid #(
      .WIDTH(PF_W)
  ) u_pass_slice (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(s_cpass_valid),
      .s_ready(s_cpass_ready),
      .s_data(cpass_fields),
      .m_valid(next_pass_valid),
      .m_ready(next_pass_take),
      .m_data(next_pass)
  );

  // Hold the pass whose words are issued
  reg pass_valid_reg;
  reg [ROWS_W-1:0] rows_left_reg;
  reg pass_lane1_reg;
  reg pass_first_reg;
  reg pass_last_reg;
  reg pass_sweep_end_reg;
  reg [ADDR_W-1:0] word_addr_reg;
  reg [SWEEP_W-1:0] sweep_words_reg;
  reg [PENDING_W-1:0] pending_reg;
  reg inflight_valid_reg;
  reg [ADDR_W-1:0] inflight_addr_reg;
  reg inflight_first_reg;
  reg inflight_last_reg;
  reg inflight_lane1_reg;

  // Declare the accumulate stage for the port arbiter
  reg c_valid_reg;
  reg [SLOT_W-1:0] c_slot_reg;
  reg c_word_end_reg;
  reg [ADDR_W-1:0] c_addr_reg;
  reg c_write_reg;
  reg c_output_reg;
  reg c_lane1_reg;
  reg [WORD_W-1:0] c_word_reg[0:LANES-1];
  wire c_move;

  wire [ENTRY_COUNT_W-1:0] entry_count;
  wire write_now = c_valid_reg && c_word_end_reg && c_write_reg;
  wire retire = c_move && c_word_end_reg;

  // Stall a read of angle a + 1 until angle a has written the same word,
  // rather than forward. Words retire in issue order and every sweep of a band
  // has sweep_words_reg words, so that write has landed once fewer words than
  // that are pending. Only bands of five words or fewer per angle ever stall.
  // A band's first angle writes a word only after its rows, which follow the
  // previous band's last reads.
  wire word_last = (rows_left_reg <= ROWS_PER_WORD);
  wire word_reads = !pass_first_reg;
  wire [ENTRY_COUNT_W:0] entry_held = {1'b0, entry_count};
  wire [ENTRY_COUNT_W:0] entry_claimed = entry_held + {{ENTRY_COUNT_W{1'b0}}, inflight_valid_reg};
  wire entry_room = (entry_claimed < ENTRY_LIMIT);
  wire word_hazard = ({{(SWEEP_W - PENDING_W) {1'b0}}, pending_reg} >= sweep_words_reg);
  wire issue = pass_valid_reg && entry_room && (!word_reads || (!write_now && !word_hazard));
  wire read_now = issue && word_reads;
  wire [ADDR_W-1:0] word_addr_after = word_addr_reg + {{(ADDR_W - 1) {1'b0}}, issue};
  wire sweep_start = (next_pass[PF_INDEX+:PASS_W] == {PASS_W{1'b0}});

  assign next_pass_take = !pass_valid_reg || (issue && word_last);

  // Load passes and step through their words
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pass_valid_reg <= 1'b0;
      rows_left_reg  <= {ROWS_W{1'b0}};
      word_addr_reg  <= {ADDR_W{1'b0}};
    end else if (next_pass_valid && next_pass_take) begin
      pass_valid_reg <= 1'b1;
      rows_left_reg  <= next_pass[PF_ROWS+:ROWS_W];
      word_addr_reg  <= sweep_start ? {ADDR_W{1'b0}} : word_addr_after;
    end else if (issue) begin
      pass_valid_reg <= !word_last;
      rows_left_reg  <= rows_left_reg - ROWS_PER_WORD;
      word_addr_reg  <= word_addr_after;
    end
  end

  always @(posedge aclk) begin
    if (next_pass_valid && next_pass_take) begin
      pass_lane1_reg <= next_pass[PF_LANE1];
      pass_first_reg <= next_pass[PF_FIRST];
      pass_last_reg <= next_pass[PF_LAST];
      pass_sweep_end_reg <= next_pass[PF_SWEEP_END];
    end
  end

  // Count the words of each sweep and the words pending
  wire [PENDING_W-1:0] pending_issued = pending_reg + {{(PENDING_W - 1) {1'b0}}, issue};

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      sweep_words_reg <= {SWEEP_W{1'b0}};
      pending_reg <= {PENDING_W{1'b0}};
    end else begin
      if (issue && word_last && pass_sweep_end_reg) begin
        sweep_words_reg <= {1'b0, word_addr_reg} + 1'b1;
      end
      pending_reg <= pending_issued - {{(PENDING_W - 1) {1'b0}}, retire};
    end
  end

  // Follow the issued word to the queue
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      inflight_valid_reg <= 1'b0;
    end else begin
      inflight_valid_reg <= issue;
    end
  end

  always @(posedge aclk) begin
    if (issue) begin
      inflight_addr_reg  <= word_addr_reg;
      inflight_first_reg <= pass_first_reg;
      inflight_last_reg  <= pass_last_reg;
      inflight_lane1_reg <= pass_lane1_reg;
    end
  end

  // Drive the accumulator port, writes first
  wire [LANES-1:0] write_lanes = {c_lane1_reg, 1'b1};
  wire [LANES-1:0] read_lanes = {pass_lane1_reg, 1'b1};
  wire [LANES-1:0] acc_ce = write_now ? write_lanes : read_now ? read_lanes : {LANES{1'b0}};
  wire acc_we = write_now;
  wire [ADDR_W-1:0] acc_addr = write_now ? c_addr_reg : word_addr_reg;
  wire [LANES*WORD_W-1:0] acc_wdata;
  wire [LANES*WORD_W-1:0] acc_rdata;

  integer index;
  integer word_slot;
  genvar lane;
  genvar slice;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
      assign acc_wdata[lane*WORD_W+:WORD_W] = c_word_reg[lane];

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        ill_ram_sp #(
            .WIDTH(SLICE_W),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk(aclk),
            .ce(acc_ce[lane]),
            .we(acc_we),
            .addr(acc_addr),
            .wdata(acc_wdata[lane*WORD_W+slice*SLICE_W+:SLICE_W]),
            .rdata(acc_rdata[lane*WORD_W+slice*SLICE_W+:SLICE_W])
        );
      end
    end
  endgenerate

  // Queue the words for their rows. The room check keeps a slot free for
  // every push, so the ready is only checked by the assertions.
  // verilator lint_off UNUSEDSIGNAL
  wire entry_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [EF_W-1:0] entry_push = {
    acc_rdata, inflight_lane1_reg, inflight_last_reg, inflight_first_reg, inflight_addr_reg
  };
  wire entry_valid;
  wire entry_pop;
  wire [EF_W-1:0] entry;

  ill_fifo #(
      .WIDTH(EF_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(inflight_valid_reg),
      .s_ready(entry_push_ready),
      .s_data(entry_push),
      .m_valid(entry_valid),
      .m_ready(entry_pop),
      .m_data(entry),
      .count(entry_count)
  );

  // Take the lane sums through a slice
  wire sum_valid;
  wire sum_take;
  wire [SF_W-1:0] sum_row;

  ill_skid #(
      .WIDTH(SF_W)
  ) u_sum_slice (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(s_sum_valid),
      .s_ready(s_sum_ready),
      .s_data({s_sum_last, s_sum1, s_sum0}),
      .m_valid(sum_valid),
      .m_ready(sum_take),
      .m_data(sum_row)
  );

  // Scale each lane sum to the angle's share
  wire [ROUND_W-1:0] round = cfg[`ILL_PWB_CFG_ROUND];
  wire [BIASED_W-1:0] angle_bias = BIASED_ONE << (ANGLE_SHIFT_BASE - 1 + round);
  wire [BIASED_W-1:0] biased[0:LANES-1];
  wire [BIASED_W-1:0] shared[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      wire [SUM_W-1:0] lane_sum = sum_row[SF_SUM0+lane*SUM_W+:SUM_W];

      assign biased[lane] = {lane_sum[SUM_W-1], lane_sum} + angle_bias;
      assign shared[lane] = $signed(biased[lane]) >>> (ANGLE_SHIFT_BASE + round);
    end
  endgenerate

  // Register the shares
  reg r1_valid_reg;
  reg r1_last_reg;
  reg [ACC_W-1:0] r1_value_reg[0:LANES-1];
  wire c_ready;
  wire r1_move = r1_valid_reg && entry_valid && c_ready;
  wire r1_ready = !r1_valid_reg || r1_move;

  assign sum_take = r1_ready;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      r1_valid_reg <= 1'b0;
    end else if (r1_ready) begin
      r1_valid_reg <= sum_valid;
    end
  end

  always @(posedge aclk) begin
    if (sum_valid && r1_ready) begin
      r1_last_reg <= sum_row[SF_LAST];
      for (index = 0; index < LANES; index = index + 1) begin
        r1_value_reg[index] <= shared[index][ACC_W-1:0];
      end
    end
  end

  // Count the row's slot in its word
  reg [SLOT_W-1:0] slot_reg;
  wire word_end = (slot_reg == SLOT_LAST) || r1_last_reg;

  assign entry_pop = r1_move && word_end;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      slot_reg <= {SLOT_W{1'b0}};
    end else if (r1_move) begin
      slot_reg <= word_end ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
    end
  end

  // Add the row to the word read by the previous angle, or start the word
  // at the band's first angle
  wire [ADDR_W-1:0] entry_addr = entry[EF_ADDR+:ADDR_W];
  wire entry_first = entry[EF_FIRST];
  wire entry_last = entry[EF_LAST];
  wire entry_lane1 = entry[EF_LANE1];
  wire [ACC_W-1:0] total[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_add
      wire [WORD_W-1:0] entry_word = entry[EF_DATA+lane*WORD_W+:WORD_W];
      wire [ ACC_W-1:0] base = entry_first ? {ACC_W{1'b0}} : entry_word[slot_reg*ACC_W+:ACC_W];

      assign total[lane] = base + r1_value_reg[lane];
    end
  endgenerate

  // Accumulate or pass on the row
  wire o_ready;

  assign c_move  = c_valid_reg && (!c_output_reg || o_ready);
  assign c_ready = !c_valid_reg || c_move;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      c_valid_reg <= 1'b0;
    end else if (c_ready) begin
      c_valid_reg <= r1_move;
    end
  end

  always @(posedge aclk) begin
    if (r1_move) begin
      c_slot_reg <= slot_reg;
      c_word_end_reg <= word_end;
      c_addr_reg <= entry_addr;
      c_write_reg <= !entry_last;
      c_output_reg <= entry_last;
      c_lane1_reg <= entry_lane1;
    end
  end

  // A pass whose rows are not a multiple of four ends on a part word, and
  // the bank takes whole words. The word's first row clears the other slots,
  // so that the slots past the pass's last row are written as zeros.
  wire word_start = (slot_reg == {SLOT_W{1'b0}});

  always @(posedge aclk) begin
    if (r1_move) begin
      for (index = 0; index < LANES; index = index + 1) begin
        for (word_slot = 0; word_slot < WORD_ROWS; word_slot = word_slot + 1) begin
          if (word_slot[SLOT_W-1:0] == slot_reg) begin
            c_word_reg[index][word_slot*ACC_W+:ACC_W] <= total[index];
          end else if (word_start) begin
            c_word_reg[index][word_slot*ACC_W+:ACC_W] <= {ACC_W{1'b0}};
          end
        end
      end
    end
  end

  // Round for the output shift
  wire [SHIFT_W-1:0] shift = cfg[`ILL_PWB_CFG_SHIFT];
  wire [SCALED_W-1:0] shift_bias = (shift == {SHIFT_W{1'b0}}) ? {SCALED_W{1'b0}} :
      SCALED_ONE << (shift - 1'b1);
  wire [SCALED_W-1:0] rounded[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bias
      wire [ACC_W-1:0] acc = c_word_reg[lane][c_slot_reg*ACC_W+:ACC_W];

      assign rounded[lane] = {acc[ACC_W-1], acc} + shift_bias;
    end
  endgenerate

  // Register the rounded pixels
  reg o_valid_reg;
  reg o_lane1_reg;
  reg [SCALED_W-1:0] o_rounded_reg[0:LANES-1];
  wire pixel_room;
  wire o_move = o_valid_reg && pixel_room;
  wire c_to_o = c_valid_reg && c_output_reg && o_ready;

  assign o_ready = !o_valid_reg || o_move;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      o_valid_reg <= 1'b0;
    end else if (o_ready) begin
      o_valid_reg <= c_valid_reg && c_output_reg;
    end
  end

  always @(posedge aclk) begin
    if (c_to_o) begin
      o_lane1_reg <= c_lane1_reg;
      for (index = 0; index < LANES; index = index + 1) begin
        o_rounded_reg[index] <= rounded[index];
      end
    end
  end

  // Shift and saturate
  wire [LANES-1:0] pixel_ready;
  wire [LANES-1:0] pixel_saturated;
  wire [OUT_W-1:0] pixel[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_scale
      wire [SCALED_W-1:0] scaled = $signed(o_rounded_reg[lane]) >>> shift;
      wire [SCALED_W-OUT_W:0] high = scaled[SCALED_W-1:OUT_W-1];
      wire negative = scaled[SCALED_W-1];
      wire [OUT_W-1:0] clamp = {negative, {(OUT_W - 1) {!negative}}};

      assign pixel_saturated[lane] = !((&high) || !(|high));
      assign pixel[lane] = pixel_saturated[lane] ? clamp : scaled[OUT_W-1:0];
    end
  endgenerate

  // Fill the pixel slices in step, one per lane
  wire [LANES-1:0] pixel_lanes = {o_lane1_reg, 1'b1};
  wire [LANES-1:0] pixel_taken = o_move ? pixel_lanes : {LANES{1'b0}};

  assign pixel_room = pixel_ready[0] && (!o_lane1_reg || pixel_ready[1]);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pixel
      ill_skid #(
          .WIDTH(OUT_W)
      ) u_pixel_slice (
          .clk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .s_valid(pixel_taken[lane]),
          .s_ready(pixel_ready[lane]),
          .s_data(pixel[lane]),
          .m_valid(m_pix_valid[lane]),
          .m_ready(m_pix_ready[lane]),
          .m_data(m_pix_data[lane*OUT_W+:OUT_W])
      );
    end
  endgenerate

  // Count saturated pixels, one cycle behind the pixels
  reg [1:0] saturated_step_reg;
  reg [SATURATED_W-1:0] saturated_reg;
  wire [LANES-1:0] saturated_now = pixel_taken & pixel_saturated;

  always @(posedge aclk) begin
    if (!aresetn || job_flush || job_start) begin
      saturated_step_reg <= 2'd0;
      saturated_reg <= {SATURATED_W{1'b0}};
    end else begin
      saturated_step_reg <= {1'b0, saturated_now[0]} + {1'b0, saturated_now[1]};
      saturated_reg <= saturated_reg + {{(SATURATED_W - 2) {1'b0}}, saturated_step_reg};
    end
  end

  assign saturated = saturated_reg;

endmodule
