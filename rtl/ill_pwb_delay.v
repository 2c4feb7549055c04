// Beamformer delay generator

`include "ill_pwb_defs.vh"

module ill_pwb_delay (
    input wire aclk,
    input wire aresetn,

    // Only the pitch, t0, minimum aperture and slope fields apply here.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_CFG_W-1:0] cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`ILL_PWB_APOD_W-1:0] cfg_apod,
    input wire job_flush,

    // Pass descriptors. klo, the pass index and the angle and job flags are
    // for the taps and the compounder.
    input wire s_pass_valid,
    output wire s_pass_ready,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_PD_W-1:0] s_pass_data,
    // verilator lint_on UNUSEDSIGNAL

    output wire m_row_valid,
    input wire m_row_ready,
    output wire [`ILL_PWB_POS_W-1:0] m_row_base0,
    output wire [`ILL_PWB_POS_W-1:0] m_row_base1,
    output wire [`ILL_PWB_GENERATORS*`ILL_PWB_RX64_W-1:0] m_row_rx,
    output wire [`ILL_PWB_GENERATORS*`ILL_PWB_WEIGHT_W-1:0] m_row_weight,
    output wire m_row_first,
    output wire m_row_last,
    output wire m_row_half,
    output wire m_row_half_last,
    output wire m_row_lane1
);

  localparam GENERATORS = `ILL_PWB_GENERATORS;
  localparam RX_W = `ILL_PWB_RX_W;
  localparam RX64_W = `ILL_PWB_RX64_W;
  localparam RESIDUAL_W = `ILL_PWB_RESIDUAL_W;
  localparam RADICAND_W = `ILL_PWB_RADICAND_W;
  localparam WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam TX_W = `ILL_PWB_TX_W;
  localparam TX_FRAC = `ILL_PWB_TX_FRAC;
  localparam ROW_A_W = `ILL_PWB_ROW_A_W;
  localparam POS_W = `ILL_PWB_POS_W;
  localparam ROW_W = `ILL_PWB_ROW_W;
  localparam XPOS_W = `ILL_PWB_XPOS_W;
  localparam OFFSET_W = `ILL_PWB_OFFSET_W;
  localparam PITCH_W = `ILL_PWB_PITCH_W;
  localparam T0_W = `ILL_PWB_T0_W;
  localparam AMIN16_W = `ILL_PWB_AMIN16_W;
  localparam SLOPE_W = `ILL_PWB_SLOPE_W;
  localparam APERTURE_W = `ILL_PWB_APERTURE_W;
  localparam STEPS = `ILL_PWB_STEPS;
  localparam TEST_W = `ILL_PWB_TEST_W;
  localparam SLOT_W = `ILL_PWB_SLOT_W;
  localparam DIST_W = `ILL_PWB_DIST_W;
  localparam RECIP_W = `ILL_PWB_RECIP_W;
  localparam RECIP_INDEX_W = `ILL_PWB_RECIP_INDEX_W;
  localparam WINDOWS = `ILL_PWB_WINDOWS;
  localparam SLOPE_SUM_W = `ILL_PWB_SLOPE_SUM_W;

  localparam [SLOT_W-1:0] LAST_SLOT = GENERATORS - 1;
  localparam [ROW_W-1:0] ONE_ROW = 1;
  localparam ROW_SQUARE_W = 2 * ROW_W;
  localparam DIST_SQUARE_W = 2 * DIST_W - 1;
  localparam ROW_SCALE = 6;
  localparam SLOPE_SHIFT = 10;
  localparam TRACK_W = 4;

  // Reciprocal table: floor(2^14 / (top + 1)) for the top 7 aperture bits
  localparam RECIP_ENTRIES = 1 << RECIP_INDEX_W;
  localparam RECIP_NUMERATOR = 1 << 14;
  localparam SHORTEST_LENGTH = 5;
  localparam LOW_PAD = RECIP_INDEX_W + 1 - SHORTEST_LENGTH;

  // Loader states
  localparam LOAD_STATE_W = 2;
  localparam [LOAD_STATE_W-1:0] LOAD_IDLE = 2'd0;
  localparam [LOAD_STATE_W-1:0] LOAD_PREPARE = 2'd1;
  localparam [LOAD_STATE_W-1:0] LOAD_ISSUE = 2'd2;
  localparam [LOAD_STATE_W-1:0] LOAD_DRAIN = 2'd3;

  // Job configuration
  wire [PITCH_W-1:0] cfg_pitch = cfg[`ILL_PWB_CFG_PITCH];
  wire [T0_W-1:0] cfg_t0 = cfg[`ILL_PWB_CFG_T0];
  wire [AMIN16_W-1:0] cfg_amin16 = cfg[`ILL_PWB_CFG_AMIN16];
  wire [SLOPE_W-1:0] cfg_slope = cfg[`ILL_PWB_CFG_SLOPE];

  wire pass_accept = s_pass_valid && s_pass_ready;

  // Row pipeline: every stage moves when the output row is taken or empty
  reg out_valid_reg;
  wire advance = !out_valid_reg || m_row_ready;

  // Pass loader
  // One pass is loaded while the one before it runs: its offsets into the
  // parity buffers and its first-row roots into the shadows. The shadows are
  // free once the first row of the pass before has reached the generators.
  reg [LOAD_STATE_W-1:0] load_state_reg;
  reg [LOAD_STATE_W-1:0] load_state_next;
  reg shadow_busy_reg;
  reg shadow_busy_next;
  reg pending_valid_reg;
  reg pending_valid_next;
  reg load_parity_reg;
  reg pass_ready_reg;
  reg [TRACK_W-1:0] inflight_reg;
  reg [TRACK_W-1:0] inflight_next;
  reg [SLOT_W-1:0] issue_slot_reg;
  reg [OFFSET_W-1:0] offset_reg;

  // Pending pass, held for the issuer
  reg [TX_W-1:0] pending_tx0_reg;
  reg [TX_W-1:0] pending_tx1_reg;
  reg [ROW_A_W-1:0] pending_row_a_reg;
  reg [ROW_W-1:0] pending_row_reg;
  reg [ROW_W-1:0] pending_rows_reg;
  reg pending_lane1_reg;
  reg pending_half_reg;
  reg pending_half_last_reg;
  reg pending_parity_reg;
  reg [ROW_SQUARE_W-1:0] row_square_reg;
  reg [SLOPE_SUM_W-1:0] pending_slope_sum_reg;

  // Square root stages
  reg dist_valid_reg;
  reg [SLOT_W-1:0] dist_slot_reg;
  reg [DIST_W-1:0] dist_reg;
  reg square_valid_reg;
  reg [SLOT_W-1:0] square_slot_reg;
  reg [DIST_SQUARE_W-1:0] square_reg;
  reg radicand_valid_reg;
  reg [SLOT_W-1:0] radicand_slot_reg;
  reg [RADICAND_W-1:0] radicand_reg;
  wire root_valid;
  wire [RX_W-1:0] root_value;
  wire [RESIDUAL_W-1:0] root_residual;
  wire [SLOT_W-1:0] root_slot;

  wire take_pending;
  reg f3_valid_reg;
  reg f3_first_reg;
  wire pass_started = advance && f3_valid_reg && f3_first_reg;
  wire load_done = (load_state_reg == LOAD_DRAIN) && root_valid && (root_slot == LAST_SLOT);

  // Sequence the load
  always @(*) begin
    load_state_next = load_state_reg;
    shadow_busy_next = shadow_busy_reg;
    pending_valid_next = pending_valid_reg;
    inflight_next = inflight_reg + {{(TRACK_W - 1) {1'b0}}, radicand_valid_reg} -
        {{(TRACK_W - 1) {1'b0}}, root_valid};
    case (load_state_reg)
      LOAD_IDLE: begin
        if (pass_accept) begin
          load_state_next = LOAD_PREPARE;
        end
      end
      LOAD_PREPARE: begin
        load_state_next = LOAD_ISSUE;
      end
      LOAD_ISSUE: begin
        if (issue_slot_reg == LAST_SLOT) begin
          load_state_next = LOAD_DRAIN;
        end
      end
      default: begin
        if (load_done) begin
          load_state_next = LOAD_IDLE;
        end
      end
    endcase
    if (pass_accept) begin
      shadow_busy_next = 1'b1;
    end else if (pass_started) begin
      shadow_busy_next = 1'b0;
    end
    if (load_done) begin
      pending_valid_next = 1'b1;
    end else if (take_pending) begin
      pending_valid_next = 1'b0;
    end
    if (job_flush) begin
      load_state_next = LOAD_IDLE;
      shadow_busy_next = 1'b0;
      pending_valid_next = 1'b0;
    end
  end

  // Take a pass when the shadows are free and no stale root is in flight
  always @(posedge aclk) begin
    if (!aresetn) begin
      load_state_reg <= LOAD_IDLE;
      shadow_busy_reg <= 1'b0;
      pending_valid_reg <= 1'b0;
      load_parity_reg <= 1'b0;
      pass_ready_reg <= 1'b0;
      inflight_reg <= {TRACK_W{1'b0}};
    end else begin
      load_state_reg <= load_state_next;
      shadow_busy_reg <= shadow_busy_next;
      pending_valid_reg <= pending_valid_next;
      inflight_reg <= inflight_next;
      pass_ready_reg <= (load_state_next == LOAD_IDLE) && !shadow_busy_next &&
          (inflight_next == {TRACK_W{1'b0}});
      if (job_flush) begin
        load_parity_reg <= 1'b0;
      end else if (pass_accept) begin
        load_parity_reg <= !load_parity_reg;
      end
    end
  end

  // Capture the pass
  always @(posedge aclk) begin
    if (pass_accept) begin
      pending_tx0_reg <= s_pass_data[`ILL_PWB_PD_TX0];
      pending_tx1_reg <= s_pass_data[`ILL_PWB_PD_TX1];
      pending_row_a_reg <= s_pass_data[`ILL_PWB_PD_ROW_A];
      pending_row_reg <= s_pass_data[`ILL_PWB_PD_ROW0];
      pending_rows_reg <= s_pass_data[`ILL_PWB_PD_ROWS];
      pending_lane1_reg <= s_pass_data[`ILL_PWB_PD_LANE1];
      pending_half_reg <= s_pass_data[`ILL_PWB_PD_HALF];
      pending_half_last_reg <= s_pass_data[`ILL_PWB_PD_HALF_LAST];
      pending_parity_reg <= load_parity_reg;
    end
  end

  // Square the first row and scale it by the slope
  always @(posedge aclk) begin
    if (load_state_reg == LOAD_PREPARE) begin
      row_square_reg <= {{ROW_W{1'b0}}, pending_row_reg} * {{ROW_W{1'b0}}, pending_row_reg};
      pending_slope_sum_reg <= {{(SLOPE_SUM_W - ROW_W) {1'b0}}, pending_row_reg} *
          {{(SLOPE_SUM_W - SLOPE_W) {1'b0}}, cfg_slope};
    end
  end

  // Walk the generators from j = -1, one offset a cycle
  always @(posedge aclk) begin
    if (pass_accept) begin
      issue_slot_reg <= {SLOT_W{1'b0}};
      offset_reg <= {{(OFFSET_W - XPOS_W) {1'b0}}, s_pass_data[`ILL_PWB_PD_XPOS]} +
          {{(OFFSET_W - PITCH_W) {1'b0}}, cfg_pitch};
    end else if (load_state_reg == LOAD_ISSUE) begin
      issue_slot_reg <= issue_slot_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      offset_reg <= offset_reg - {{(OFFSET_W - PITCH_W) {1'b0}}, cfg_pitch};
    end
  end

  // Clear the stage valids in reset and on a flush
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      dist_valid_reg <= 1'b0;
      square_valid_reg <= 1'b0;
      radicand_valid_reg <= 1'b0;
    end else begin
      dist_valid_reg <= (load_state_reg == LOAD_ISSUE);
      square_valid_reg <= dist_valid_reg;
      radicand_valid_reg <= square_valid_reg;
    end
  end

  // Form the radicand 64 n0^2 + d16^2
  wire [DIST_W-1:0] offset_low = offset_reg[DIST_W-1:0];
  wire [DIST_W-1:0] offset_magnitude = offset_reg[OFFSET_W-1] ? -offset_low : offset_low;

  always @(posedge aclk) begin
    dist_slot_reg <= issue_slot_reg;
    dist_reg <= offset_magnitude;
    square_slot_reg <= dist_slot_reg;
    square_reg <= {{(DIST_SQUARE_W - DIST_W) {1'b0}}, dist_reg} *
        {{(DIST_SQUARE_W - DIST_W) {1'b0}}, dist_reg};
    radicand_slot_reg <= square_slot_reg;
    radicand_reg <= {{(RADICAND_W - ROW_SQUARE_W - ROW_SCALE) {1'b0}}, row_square_reg,
                     {ROW_SCALE{1'b0}}} +
        {{(RADICAND_W - DIST_SQUARE_W) {1'b0}}, square_reg};
  end

  ill_pwb_isqrt #(
      .TAG_W(SLOT_W)
  ) u_isqrt (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_valid(radicand_valid_reg),
      .s_radicand(radicand_reg),
      .s_tag(radicand_slot_reg),
      .m_valid(root_valid),
      .m_root(root_value),
      .m_residual(root_residual),
      .m_tag(root_slot)
  );

  // Write roots only for the pass being loaded, with e - r for the first tests
  wire [RESIDUAL_W-1:0] root_base = root_residual - {{(RESIDUAL_W - RX_W) {1'b0}}, root_value};
  wire load_valid = root_valid && ((load_state_reg == LOAD_ISSUE) || (load_state_reg == LOAD_DRAIN));

  // Issuer: the next row to enter the pipeline
  reg issue_valid_reg;
  reg issue_first_reg;
  reg [ROW_W-1:0] issue_row_reg;
  reg [ROW_W-1:0] issue_left_reg;
  reg [SLOPE_SUM_W-1:0] issue_slope_sum_reg;
  reg [TX_W-1:0] issue_tx0_reg;
  reg [TX_W-1:0] issue_tx1_reg;
  reg [ROW_A_W-1:0] issue_row_a_reg;
  reg issue_parity_reg;
  reg issue_lane1_reg;
  reg issue_half_reg;
  reg issue_half_last_reg;

  wire issue_last = (issue_left_reg == ONE_ROW);
  wire issue_move = advance && issue_valid_reg;
  assign take_pending = pending_valid_reg && (!issue_valid_reg || (issue_move && issue_last));
  wire [TX_W-1:0] row_a_wide = {{(TX_W - ROW_A_W) {issue_row_a_reg[ROW_A_W-1]}}, issue_row_a_reg};

  // Start the pending pass as the last row of the one before leaves
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      issue_valid_reg <= 1'b0;
    end else if (take_pending) begin
      issue_valid_reg <= 1'b1;
    end else if (issue_move && issue_last) begin
      issue_valid_reg <= 1'b0;
    end
  end

  // Step the row, the slope sum and both transmit accumulators
  always @(posedge aclk) begin
    if (take_pending) begin
      issue_first_reg <= 1'b1;
      issue_row_reg <= pending_row_reg;
      issue_left_reg <= pending_rows_reg;
      issue_slope_sum_reg <= pending_slope_sum_reg;
      issue_tx0_reg <= pending_tx0_reg;
      issue_tx1_reg <= pending_tx1_reg;
      issue_row_a_reg <= pending_row_a_reg;
      issue_parity_reg <= pending_parity_reg;
      issue_lane1_reg <= pending_lane1_reg;
      issue_half_reg <= pending_half_reg;
      issue_half_last_reg <= pending_half_last_reg;
    end else if (issue_move) begin
      issue_first_reg <= 1'b0;
      issue_row_reg <= issue_row_reg + ONE_ROW;
      issue_left_reg <= issue_left_reg - ONE_ROW;
      issue_slope_sum_reg <= issue_slope_sum_reg + {{(SLOPE_SUM_W - SLOPE_W) {1'b0}}, cfg_slope};
      issue_tx0_reg <= issue_tx0_reg + row_a_wide;
      issue_tx1_reg <= issue_tx1_reg + row_a_wide;
    end
  end

  // Pass flags carried with each row: first, last, half, half last, lane 1
  localparam FLAGS_W = 5;
  localparam FLAG_FIRST = 0;
  localparam FLAG_LAST = 1;
  localparam FLAG_HALF = 2;
  localparam FLAG_HALF_LAST = 3;
  localparam FLAG_LANE1 = 4;

  reg f1_valid_reg;
  reg f2_valid_reg;
  reg f4_valid_reg;
  reg [FLAGS_W-1:0] f1_flags_reg;
  reg [FLAGS_W-1:0] f2_flags_reg;
  reg [FLAGS_W-1:0] f3_flags_reg;
  reg [FLAGS_W-1:0] f4_flags_reg;
  reg [FLAGS_W-1:0] out_flags_reg;
  wire [FLAGS_W-1:0] issue_flags = {
    issue_lane1_reg, issue_half_last_reg, issue_half_reg, issue_last, issue_first_reg
  };

  // Move the valid bits
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      f1_valid_reg  <= 1'b0;
      f2_valid_reg  <= 1'b0;
      f3_valid_reg  <= 1'b0;
      f4_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else if (advance) begin
      f1_valid_reg  <= issue_valid_reg;
      f2_valid_reg  <= f1_valid_reg;
      f3_valid_reg  <= f2_valid_reg;
      f4_valid_reg  <= f3_valid_reg;
      out_valid_reg <= f4_valid_reg;
    end
  end

  // Stage 1: aperture and transmit terms of the issued row
  // txr = (tx + 2^15) >>> 16 is the integer part plus fraction bit 15.
  wire [APERTURE_W-1:0] slope_aperture = issue_slope_sum_reg[SLOPE_SUM_W-1:SLOPE_SHIFT];
  wire [APERTURE_W-1:0] amin_wide = {{(APERTURE_W - AMIN16_W) {1'b0}}, cfg_amin16};
  wire [POS_W-1:0] t0_wide = {{(POS_W - T0_W) {1'b0}}, cfg_t0};
  wire [POS_W-1:0] base0 = {
    {(POS_W - TX_W + TX_FRAC) {issue_tx0_reg[TX_W-1]}}, issue_tx0_reg[TX_W-1:TX_FRAC]
  } + {{(POS_W - 1) {1'b0}}, issue_tx0_reg[TX_FRAC-1]} - t0_wide;
  wire [POS_W-1:0] base1 = {
    {(POS_W - TX_W + TX_FRAC) {issue_tx1_reg[TX_W-1]}}, issue_tx1_reg[TX_W-1:TX_FRAC]
  } + {{(POS_W - 1) {1'b0}}, issue_tx1_reg[TX_FRAC-1]} - t0_wide;

  reg [ROW_W-1:0] f1_row_reg;
  reg [APERTURE_W-1:0] f1_aperture_reg;
  reg [POS_W-1:0] f1_base0_reg;
  reg [POS_W-1:0] f1_base1_reg;
  reg f1_parity_reg;

  always @(posedge aclk) begin
    if (advance) begin
      f1_flags_reg <= issue_flags;
      f1_row_reg <= issue_row_reg;
      f1_aperture_reg <= (slope_aperture > amin_wide) ? slope_aperture : amin_wide;
      f1_base0_reg <= base0;
      f1_base1_reg <= base1;
      f1_parity_reg <= issue_parity_reg;
    end
  end

  // Stage 2: reciprocal of the aperture
  // The aperture has m = 5 to 16 bits. The window picks bits m + 2 up of
  // |d| x recip, and recip comes from the top 7 bits rounded up, so the
  // estimate is never high and at most one low.
  wire [RECIP_ENTRIES*RECIP_W-1:0] recip_table;
  wire [WINDOWS*RECIP_INDEX_W-1:0] top_by_window;
  wire [APERTURE_W+LOW_PAD-2:0] aperture_low = {f1_aperture_reg[APERTURE_W-2:0], {LOW_PAD{1'b0}}};
  reg [WINDOWS-1:0] window;
  reg [RECIP_INDEX_W-1:0] recip_index;
  integer length;

  genvar entry;
  genvar top;
  generate
    for (entry = 0; entry < RECIP_ENTRIES; entry = entry + 1) begin : g_recip
      localparam [RECIP_W-1:0] RECIP = RECIP_NUMERATOR / (RECIP_ENTRIES + entry + 1);
      assign recip_table[entry*RECIP_W+:RECIP_W] = RECIP;
    end

    // The 6 bits below the leading one, for each aperture length
    for (top = 0; top < WINDOWS; top = top + 1) begin : g_top
      assign top_by_window[top*RECIP_INDEX_W+:RECIP_INDEX_W] =
          aperture_low[top+RECIP_INDEX_W-1-:RECIP_INDEX_W];
    end
  endgenerate

  // Find the leading one
  always @(*) begin
    window = {WINDOWS{1'b0}};
    recip_index = {RECIP_INDEX_W{1'b0}};
    for (length = SHORTEST_LENGTH; length < SHORTEST_LENGTH + WINDOWS; length = length + 1) begin
      if (f1_aperture_reg[length-1] && ((f1_aperture_reg >> length) == {APERTURE_W{1'b0}})) begin
        window[length-SHORTEST_LENGTH] = 1'b1;
        recip_index = recip_index |
            top_by_window[(length-SHORTEST_LENGTH)*RECIP_INDEX_W+:RECIP_INDEX_W];
      end
    end
  end

  reg [ROW_W-1:0] f2_row_reg;
  reg [APERTURE_W-1:0] f2_aperture_reg;
  reg [RECIP_W-1:0] f2_recip_reg;
  reg [WINDOWS-1:0] f2_window_reg;
  reg [POS_W-1:0] f2_base0_reg;
  reg [POS_W-1:0] f2_base1_reg;
  reg f2_parity_reg;

  always @(posedge aclk) begin
    if (advance) begin
      f2_flags_reg <= f1_flags_reg;
      f2_row_reg <= f1_row_reg;
      f2_aperture_reg <= f1_aperture_reg;
      f2_recip_reg <= recip_table[recip_index*RECIP_W+:RECIP_W];
      f2_window_reg <= window;
      f2_base0_reg <= f1_base0_reg;
      f2_base1_reg <= f1_base1_reg;
      f2_parity_reg <= f1_parity_reg;
    end
  end

  // Stage 3: the generators estimate the index
  // Step bases
  wire [STEPS*TEST_W-1:0] step_base;

  ill_pwb_delay_steps u_steps (
      .row(f2_row_reg),
      .first(f2_flags_reg[FLAG_FIRST]),
      .step_base(step_base)
  );

  reg [APERTURE_W-1:0] f3_aperture_reg;
  reg [STEPS*TEST_W-1:0] f3_step_base_reg;
  reg [POS_W-1:0] f3_base0_reg;
  reg [POS_W-1:0] f3_base1_reg;

  always @(posedge aclk) begin
    if (advance) begin
      f3_flags_reg <= f2_flags_reg;
      f3_first_reg <= f2_flags_reg[FLAG_FIRST];
      f3_aperture_reg <= f2_aperture_reg;
      f3_step_base_reg <= step_base;
      f3_base0_reg <= f2_base0_reg;
      f3_base1_reg <= f2_base1_reg;
    end
  end

  // Stage 4: the generators step and test the index
  reg [POS_W-1:0] f4_base0_reg;
  reg [POS_W-1:0] f4_base1_reg;

  always @(posedge aclk) begin
    if (advance) begin
      f4_flags_reg <= f3_flags_reg;
      f4_base0_reg <= f3_base0_reg;
      f4_base1_reg <= f3_base1_reg;
    end
  end

  // Output row: the generators round to T/64 and look up the weights
  reg [POS_W-1:0] out_base0_reg;
  reg [POS_W-1:0] out_base1_reg;

  always @(posedge aclk) begin
    if (advance) begin
      out_flags_reg <= f4_flags_reg;
      out_base0_reg <= f4_base0_reg;
      out_base1_reg <= f4_base1_reg;
    end
  end

  // Receive generators, j = slot - 1
  wire step_enable = advance && f3_valid_reg;

  genvar slot;
  generate
    for (slot = 0; slot < GENERATORS; slot = slot + 1) begin : g_gen
      ill_pwb_delay_gen #(
          .SLOT(slot)
      ) u_gen (
          .aclk(aclk),
          .cfg_apod(cfg_apod),
          .dist_valid(dist_valid_reg),
          .dist_slot(dist_slot_reg),
          .dist_parity(pending_parity_reg),
          .dist_value(dist_reg),
          .load_valid(load_valid),
          .load_slot(root_slot),
          .load_root(root_value),
          .load_base(root_base),
          .advance(advance),
          .estimate_parity(f2_parity_reg),
          .estimate_aperture(f2_aperture_reg),
          .estimate_recip(f2_recip_reg),
          .estimate_window(f2_window_reg),
          .correct_aperture(f3_aperture_reg),
          .step_enable(step_enable),
          .step_init(f3_first_reg),
          .step_base(f3_step_base_reg),
          .rx(m_row_rx[slot*RX64_W+:RX64_W]),
          .weight(m_row_weight[slot*WEIGHT_W+:WEIGHT_W])
      );
    end
  endgenerate

  assign s_pass_ready = pass_ready_reg;
  assign m_row_valid = out_valid_reg;
  assign m_row_base0 = out_base0_reg;
  assign m_row_base1 = out_base1_reg;
  assign m_row_first = out_flags_reg[FLAG_FIRST];
  assign m_row_last = out_flags_reg[FLAG_LAST];
  assign m_row_half = out_flags_reg[FLAG_HALF];
  assign m_row_half_last = out_flags_reg[FLAG_HALF_LAST];
  assign m_row_lane1 = out_flags_reg[FLAG_LANE1];

endmodule
