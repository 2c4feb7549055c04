// Half-band decimate-by-2 stage

`include "ill_ste_defs.vh"

module ill_ste_halfband (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    input wire s_last,
    input wire s_fill_last,
    input wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] s_data,
    output wire m_valid,
    output wire m_last,
    output wire m_fill_last,
    output wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] m_data
);

  // Widths
  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam LANES = `ILL_BEAT_SAMPLES;
  localparam VECTOR_W = LANES * SAMPLE_W;
  localparam OUTPUTS = LANES / 2;
  localparam GROUP_W = OUTPUTS * SAMPLE_W;
  localparam WINDOW = 2 * LANES + 1;
  localparam PAIR_W = SAMPLE_W + 1;
  localparam TAP3_W = PAIR_W + 2;
  localparam TAP25_W = PAIR_W + 5;
  localparam TAP150_W = PAIR_W + 8;
  localparam CENTRE_W = SAMPLE_W + 9;
  // The taps' absolute sum is 612, so 26 bits hold any sum
  localparam SUM_W = 26;
  localparam SHIFT = `ILL_HB_SHIFT;
  localparam SHIFTED_W = SUM_W - SHIFT;

  // Rounding term and output limits
  localparam signed [CENTRE_W-1:0] ROUND = 1 << (SHIFT - 1);
  localparam signed [SHIFTED_W-1:0] SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam signed [SHIFTED_W-1:0] SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  // Line position: vectors seen in this line, saturating at two
  localparam [1:0] SEEN_NONE = 2'd0;
  localparam [1:0] SEEN_TWO = 2'd2;

  // Input history and line state
  reg [VECTOR_W-1:0] older_reg;
  reg [VECTOR_W-1:0] newer_reg;
  reg [1:0] seen_reg;
  reg tail_reg;
  reg tail_fill_last_reg;
  reg parity_reg;

  // Event tags through the arithmetic pipeline
  reg pair_valid_reg;
  reg pair_odd_reg;
  reg pair_final_reg;
  reg pair_fill_last_reg;
  reg tap_valid_reg;
  reg tap_odd_reg;
  reg tap_final_reg;
  reg tap_fill_last_reg;
  reg half_valid_reg;
  reg half_odd_reg;
  reg half_final_reg;
  reg half_fill_last_reg;

  // Output packing
  reg [GROUP_W-1:0] held_reg;
  reg m_valid_reg;
  reg m_last_reg;
  reg m_fill_last_reg;
  reg [VECTOR_W-1:0] m_data_reg;

  // Every vector from the third on completes a group of four outputs. The
  // last group of a line is finished in the tail cycle after it, which the
  // producer must leave idle.
  wire take = s_valid && !flush;
  wire event_now = (take && (seen_reg == SEEN_TWO)) || tail_reg;

  reg signed [SAMPLE_W-1:0] window[0:WINDOW-1];
  wire [GROUP_W-1:0] group;
  integer lane;

  // Track the line and keep the two previous vectors
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      seen_reg <= SEEN_NONE;
      tail_reg <= 1'b0;
      tail_fill_last_reg <= 1'b0;
      parity_reg <= 1'b0;
    end else begin
      tail_reg <= take && s_last;
      tail_fill_last_reg <= take && s_last && s_fill_last;
      if (take && s_last) begin
        seen_reg <= SEEN_NONE;
      end else if (take && (seen_reg != SEEN_TWO)) begin
        seen_reg <= seen_reg + 1'b1;
      end
      if (tail_reg) begin
        parity_reg <= 1'b0;
      end else if (event_now) begin
        parity_reg <= !parity_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      older_reg <= newer_reg;
      newer_reg <= s_data;
    end
  end

  // Gather the window of 17 samples. The tail event after a line's last
  // vector has no next vector, so its 17th sample is zero. Only outputs past
  // the line's end depend on that sample.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      window[lane] = older_reg[lane*SAMPLE_W+:SAMPLE_W];
      window[LANES+lane] = newer_reg[lane*SAMPLE_W+:SAMPLE_W];
    end
    window[WINDOW-1] = tail_reg ? {SAMPLE_W{1'b0}} : s_data[SAMPLE_W-1:0];
  end

  // Move the event tags along
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      pair_valid_reg <= 1'b0;
      tap_valid_reg  <= 1'b0;
      half_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= event_now;
      tap_valid_reg  <= pair_valid_reg;
      half_valid_reg <= tap_valid_reg;
    end
  end

  always @(posedge clk) begin
    pair_odd_reg <= parity_reg;
    pair_final_reg <= tail_reg;
    pair_fill_last_reg <= tail_fill_last_reg;
    tap_odd_reg <= pair_odd_reg;
    tap_final_reg <= pair_final_reg;
    tap_fill_last_reg <= pair_fill_last_reg;
    half_odd_reg <= tap_odd_reg;
    half_final_reg <= tap_final_reg;
    half_fill_last_reg <= tap_fill_last_reg;
  end

  // Filter one output per lane
  genvar output_lane;
  generate
    for (output_lane = 0; output_lane < OUTPUTS; output_lane = output_lane + 1) begin : g_output
      localparam BASE = 2 * output_lane;

      reg signed [PAIR_W-1:0] outer_reg;
      reg signed [PAIR_W-1:0] inner_reg;
      reg signed [PAIR_W-1:0] near_reg;
      reg signed [SAMPLE_W-1:0] centre_reg;
      reg signed [TAP3_W-1:0] tap3_reg;
      reg signed [TAP25_W-1:0] tap25_reg;
      reg signed [TAP150_W-1:0] tap150_reg;
      reg signed [CENTRE_W-1:0] tap256_reg;
      reg signed [SUM_W-1:0] edge_sum_reg;
      reg signed [SUM_W-1:0] middle_sum_reg;

      wire signed [TAP3_W-1:0] outer_wide = {{(TAP3_W - PAIR_W) {outer_reg[PAIR_W-1]}}, outer_reg};
      wire signed [TAP25_W-1:0] inner_wide = {
        {(TAP25_W - PAIR_W) {inner_reg[PAIR_W-1]}}, inner_reg
      };
      wire signed [TAP150_W-1:0] near_wide = {{(TAP150_W - PAIR_W) {near_reg[PAIR_W-1]}}, near_reg};
      wire signed [CENTRE_W-1:0] centre_wide = {
        {(CENTRE_W - SAMPLE_W) {centre_reg[SAMPLE_W-1]}}, centre_reg
      };
      wire signed [SUM_W-1:0] tap3_wide = {{(SUM_W - TAP3_W) {tap3_reg[TAP3_W-1]}}, tap3_reg};
      wire signed [SUM_W-1:0] tap25_wide = {{(SUM_W - TAP25_W) {tap25_reg[TAP25_W-1]}}, tap25_reg};
      wire signed [SUM_W-1:0] tap150_wide = {
        {(SUM_W - TAP150_W) {tap150_reg[TAP150_W-1]}}, tap150_reg
      };
      wire signed [SUM_W-1:0] tap256_wide = {
        {(SUM_W - CENTRE_W) {tap256_reg[CENTRE_W-1]}}, tap256_reg
      };

      // The bits below the shift only feed the rounding.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] total = edge_sum_reg + middle_sum_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [SHIFTED_W-1:0] scaled = total[SUM_W-1:SHIFT];

      // Fold the symmetric taps into pairs
      always @(posedge clk) begin
        if (event_now) begin
          outer_reg  <= window[BASE] + window[BASE+10];
          inner_reg  <= window[BASE+2] + window[BASE+8];
          near_reg   <= window[BASE+4] + window[BASE+6];
          centre_reg <= window[BASE+5];
        end
      end

      // Scale the pairs by 3, 25 and 150
      always @(posedge clk) begin
        if (pair_valid_reg) begin
          tap3_reg <= (outer_wide <<< 1) + outer_wide;
          tap25_reg <= (inner_wide <<< 4) + (inner_wide <<< 3) + inner_wide;
          tap150_reg <= (near_wide <<< 7) + (near_wide <<< 4) + (near_wide <<< 2) + (near_wide <<< 1);
          tap256_reg <= (centre_wide <<< 8) + ROUND;
        end
      end

      // Add the taps in two pairs
      always @(posedge clk) begin
        if (tap_valid_reg) begin
          edge_sum_reg   <= tap3_wide - tap25_wide;
          middle_sum_reg <= tap150_wide + tap256_wide;
        end
      end

      // Saturate the scaled sum
      assign group[output_lane*SAMPLE_W+:SAMPLE_W] =
          (scaled > SAMPLE_MAX) ? SAMPLE_MAX[SAMPLE_W-1:0] :
          (scaled < SAMPLE_MIN) ? SAMPLE_MIN[SAMPLE_W-1:0] :
          scaled[SAMPLE_W-1:0];
    end
  endgenerate

  // Pack two groups per vector. The line's tail flushes a lone even group
  // with zeros above it.
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= half_valid_reg && (half_odd_reg || half_final_reg);
    end
  end

  always @(posedge clk) begin
    if (half_valid_reg) begin
      if (!half_odd_reg) begin
        held_reg <= group;
      end
      m_last_reg <= half_final_reg;
      m_fill_last_reg <= half_fill_last_reg;
      if (half_odd_reg) begin
        m_data_reg <= {group, held_reg};
      end else begin
        m_data_reg <= {{GROUP_W{1'b0}}, group};
      end
    end
  end

  assign m_valid = m_valid_reg;
  assign m_last = m_last_reg;
  assign m_fill_last = m_fill_last_reg;
  assign m_data = m_data_reg;

endmodule
