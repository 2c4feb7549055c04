// Receive generator and apodization lane

`include "ill_pwb_defs.vh"

module ill_pwb_delay_gen #(
    parameter SLOT = 0
) (
    input wire aclk,
    input wire [`ILL_PWB_APOD_W-1:0] cfg_apod,
    input wire dist_valid,
    input wire [`ILL_PWB_SLOT_W-1:0] dist_slot,
    input wire dist_parity,
    input wire [`ILL_PWB_DIST_W-1:0] dist_value,
    input wire load_valid,
    input wire [`ILL_PWB_SLOT_W-1:0] load_slot,
    input wire [`ILL_PWB_RX_W-1:0] load_root,
    input wire [`ILL_PWB_RESIDUAL_W-1:0] load_base,
    input wire advance,
    input wire estimate_parity,
    input wire [`ILL_PWB_APERTURE_W-1:0] estimate_aperture,
    input wire [`ILL_PWB_RECIP_W-1:0] estimate_recip,
    input wire [`ILL_PWB_WINDOWS-1:0] estimate_window,
    input wire [`ILL_PWB_APERTURE_W-1:0] correct_aperture,
    input wire step_enable,
    input wire step_init,
    input wire [`ILL_PWB_STEPS*`ILL_PWB_TEST_W-1:0] step_base,
    output wire [`ILL_PWB_RX64_W-1:0] rx,
    output wire [`ILL_PWB_WEIGHT_W-1:0] weight
);

  localparam RX_W = `ILL_PWB_RX_W;
  localparam RX64_W = `ILL_PWB_RX64_W;
  localparam RESIDUAL_W = `ILL_PWB_RESIDUAL_W;
  localparam TEST_W = `ILL_PWB_TEST_W;
  localparam STEPS = `ILL_PWB_STEPS;
  localparam STEP_W = 4;
  localparam CORRECTION_W = STEP_W + 4;
  localparam SLOT_W = `ILL_PWB_SLOT_W;
  localparam DIST_W = `ILL_PWB_DIST_W;
  localparam RECIP_W = `ILL_PWB_RECIP_W;
  localparam WINDOWS = `ILL_PWB_WINDOWS;
  localparam ESTIMATE_W = `ILL_PWB_ESTIMATE_W;
  localparam EXCESS_W = `ILL_PWB_EXCESS_W;
  localparam APERTURE_W = `ILL_PWB_APERTURE_W;
  localparam WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam [SLOT_W-1:0] SLOT_INDEX = SLOT;

  // Estimate windows: bits m + 2 up of distance x recip, for apertures of m = 5 to 16 bits
  localparam PRODUCT_W = DIST_W + RECIP_W;
  localparam WINDOW_BASE = 7;
  localparam PRODUCT_PAD_W = WINDOW_BASE + WINDOWS - 1 + ESTIMATE_W;
  localparam DIST_SHIFT = 5;

  // Carry-save adder: {carry row, sum row}, with a free bit at the bottom
  // of the carry row
  function [2*TEST_W-1:0] compress;
    input [TEST_W-1:0] a;
    input [TEST_W-1:0] b;
    input [TEST_W-1:0] c;
    input carry_in;
    reg [TEST_W-2:0] majority;
    begin
      majority = (a[TEST_W-2:0] & b[TEST_W-2:0]) | (a[TEST_W-2:0] & c[TEST_W-2:0]) |
          (b[TEST_W-2:0] & c[TEST_W-2:0]);
      compress = {majority, carry_in, a ^ b ^ c};
    end
  endfunction

  // Offsets of the two passes in flight, by pass parity
  reg [DIST_W-1:0] dist_even_reg;
  reg [DIST_W-1:0] dist_odd_reg;

  always @(posedge aclk) begin
    if (dist_valid && (dist_slot == SLOT_INDEX)) begin
      if (dist_parity) begin
        dist_odd_reg <= dist_value;
      end else begin
        dist_even_reg <= dist_value;
      end
    end
  end

  // State at the first row of the next pass: r, and e - r
  reg [RX_W-1:0] root_shadow_reg;
  reg [RESIDUAL_W-1:0] base_shadow_reg;

  always @(posedge aclk) begin
    if (load_valid && (load_slot == SLOT_INDEX)) begin
      root_shadow_reg <= load_root;
      base_shadow_reg <= load_base;
    end
  end

  // Estimate the index from the row's reciprocal
  // The estimate is floor(32 |d| / a) or one less, and the low product bits
  // are the fraction it drops.
  wire [DIST_W-1:0] distance = estimate_parity ? dist_odd_reg : dist_even_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product = {{RECIP_W{1'b0}}, distance} * {{DIST_W{1'b0}}, estimate_recip};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRODUCT_PAD_W-1:0] product_padded = {
    {(PRODUCT_PAD_W - PRODUCT_W) {1'b0}}, product[PRODUCT_W-1:WINDOW_BASE], {WINDOW_BASE{1'b0}}
  };
  reg [ESTIMATE_W-1:0] estimate;
  integer window;

  always @(*) begin
    estimate = {ESTIMATE_W{1'b0}};
    for (window = 0; window < WINDOWS; window = window + 1) begin
      if (estimate_window[window]) begin
        estimate = estimate | product_padded[WINDOW_BASE+window+:ESTIMATE_W];
      end
    end
  end

  // Compare the offset with the aperture
  // excess = a - 32 |d| - 1, so (q + 1) a <= 32 |d| exactly when q a + excess < 0.
  wire outside = ({{(APERTURE_W - DIST_W) {1'b0}}, distance} >= estimate_aperture);
  wire [EXCESS_W-1:0] excess = {{(EXCESS_W - APERTURE_W) {1'b0}}, estimate_aperture} +
      ~{{(EXCESS_W - DIST_W - DIST_SHIFT) {1'b0}}, distance, {DIST_SHIFT{1'b0}}};

  reg [ESTIMATE_W-1:0] estimate_reg;
  reg outside_reg;
  reg [EXCESS_W-1:0] excess_reg;

  always @(posedge aclk) begin
    if (advance) begin
      estimate_reg <= estimate;
      outside_reg  <= outside;
      excess_reg   <= excess;
    end
  end

  // Test the next index: estimate x aperture + excess in carry-save rows
  reg [TEST_W-1:0] partial[0:ESTIMATE_W-1];
  integer term;

  always @(*) begin
    for (term = 0; term < ESTIMATE_W; term = term + 1) begin
      partial[term] = {TEST_W{1'b0}};
      if (estimate_reg[term]) begin
        partial[term] = {{(TEST_W - APERTURE_W) {1'b0}}, correct_aperture} << term;
      end
    end
  end

  wire [TEST_W-1:0] excess_wide = {{(TEST_W - EXCESS_W) {excess_reg[EXCESS_W-1]}}, excess_reg};
  wire [2*TEST_W-1:0] index_row_a = compress(partial[0], partial[1], partial[2], 1'b0);
  wire [2*TEST_W-1:0] index_row_b = compress(partial[3], partial[4], excess_wide, 1'b0);
  wire [2*TEST_W-1:0] index_row_c = compress(
      index_row_a[TEST_W-1:0], index_row_a[2*TEST_W-1:TEST_W], index_row_b[TEST_W-1:0], 1'b0
  );
  wire [2*TEST_W-1:0] index_row_d = compress(
      index_row_c[TEST_W-1:0], index_row_c[2*TEST_W-1:TEST_W], index_row_b[2*TEST_W-1:TEST_W], 1'b0
  );

  // Only the sign of the index test is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TEST_W-1:0] index_total = index_row_d[TEST_W-1:0] + index_row_d[2*TEST_W-1:TEST_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ESTIMATE_W-1:0] estimate_late_reg;
  reg raise_reg;
  reg outside_late_reg;

  always @(posedge aclk) begin
    if (advance) begin
      estimate_late_reg <= estimate_reg;
      raise_reg <= index_total[TEST_W-1];
      outside_late_reg <= outside_reg;
    end
  end

  // Look up the weight
  wire [ESTIMATE_W-1:0] index = estimate_late_reg + {{(ESTIMATE_W - 1) {1'b0}}, raise_reg};
  reg  [  WEIGHT_W-1:0] weight_reg;

  always @(posedge aclk) begin
    if (advance) begin
      if (outside_late_reg) begin
        weight_reg <= {WEIGHT_W{1'b0}};
      end else begin
        weight_reg <= cfg_apod[index*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  // Pick the smallest step whose test passes
  // Test t holds e + 64 (2 n + 1) - (2 t + 1) r - t (t + 1) - 1, negative when
  // step t passes. Step 8 always passes when 0 to 7 fail.
  wire [STEPS*TEST_W-1:0] tests;
  reg [STEPS-2:0] passes;
  reg [STEPS-1:0] pick;
  reg [STEP_W-1:0] step;
  reg [TEST_W-1:0] base_pick;
  integer candidate;

  always @(*) begin
    for (candidate = 0; candidate < STEPS - 1; candidate = candidate + 1) begin
      passes[candidate] = tests[candidate*TEST_W+TEST_W-1];
    end
    pick[0] = passes[0];
    for (candidate = 1; candidate < STEPS - 1; candidate = candidate + 1) begin
      pick[candidate] = passes[candidate] && !passes[candidate-1];
    end
    pick[STEPS-1] = !passes[STEPS-2];
  end

  // Encode the step and select its test
  always @(*) begin
    step = {STEP_W{1'b0}};
    base_pick = {TEST_W{1'b0}};
    for (candidate = 0; candidate < STEPS; candidate = candidate + 1) begin
      if (pick[candidate]) begin
        step = step | candidate[STEP_W-1:0];
        base_pick = base_pick | tests[candidate*TEST_W+:TEST_W];
      end
    end
    if (step_init) begin
      base_pick = {{(TEST_W - RESIDUAL_W) {base_shadow_reg[RESIDUAL_W-1]}}, base_shadow_reg};
    end
  end

  reg  [  RX_W-1:0] root_reg;

  // Root term of the tests: r after a step, the shadow root at a pass start
  wire [  RX_W-1:0] root_operand = step_init ? root_shadow_reg : root_reg;
  wire [TEST_W-1:0] root_wide = {{(TEST_W - RX_W) {1'b0}}, root_operand};

  // Next tests
  // After step s: test t = test s + 64 (2 n + 3) - t (t + 1) - 2 t r - 2 t s.
  // At a pass start: test t = (e - r) + 64 (2 n + 1) - t (t + 1) - 1 - 2 t r.
  // step_base carries 64 (2 n + 1) - t (t + 1), less one at a pass start,
  // for the row entering. 2 t r is one or two shifted roots, and each
  // inverted operand's +1 goes into a free carry bit.
  genvar test;
  generate
    for (test = 0; test < STEPS; test = test + 1) begin : g_test
      localparam FIRST_USED = (test != 0);
      localparam FIRST_SHIFT = (test == 1) ? 1 : (test <= 3) ? 2 : (test <= 6) ? 3 : 4;
      localparam SECOND_USED = (test == 3) || (test == 5) || (test == 6) || (test == 7);
      localparam SECOND_SHIFT = (test == 6) ? 2 : 1;
      localparam SECOND_NEGATIVE = (test != 7);
      localparam INVERTED = 1 + FIRST_USED + (SECOND_USED && SECOND_NEGATIVE);
      localparam [CORRECTION_W-1:0] TWICE_TEST = 2 * test;

      reg [TEST_W-1:0] test_reg;
      reg [TEST_W-1:0] first_term;
      reg [TEST_W-1:0] second_term;
      reg [CORRECTION_W-1:0] correction;

      // Form the operands
      always @(*) begin
        first_term  = {TEST_W{1'b0}};
        second_term = {TEST_W{1'b0}};
        if (FIRST_USED) begin
          first_term = ~(root_wide << FIRST_SHIFT);
        end
        if (SECOND_USED && SECOND_NEGATIVE) begin
          second_term = ~(root_wide << SECOND_SHIFT);
        end else if (SECOND_USED) begin
          second_term = root_wide << SECOND_SHIFT;
        end
        correction = {CORRECTION_W{1'b0}};
        if (!step_init) begin
          correction = {{(CORRECTION_W - STEP_W) {1'b0}}, step} * TWICE_TEST;
        end
      end

      // Reduce the early operands first, so the picked test enters last
      wire [2*TEST_W-1:0] row_a = compress(
          step_base[test*TEST_W+:TEST_W], first_term, second_term, 1'b1
      );
      wire [2*TEST_W-1:0] row_b = compress(
          row_a[TEST_W-1:0],
          row_a[2*TEST_W-1:TEST_W],
          {
            {(TEST_W - CORRECTION_W) {1'b1}}, ~correction
          },
          (INVERTED >= 2)
      );
      wire [2*TEST_W-1:0] row_c = compress(
          row_b[TEST_W-1:0], row_b[2*TEST_W-1:TEST_W], base_pick, (INVERTED >= 3)
      );

      // Hold with the row
      always @(posedge aclk) begin
        if (step_enable) begin
          test_reg <= row_c[TEST_W-1:0] + row_c[2*TEST_W-1:TEST_W];
        end
      end

      assign tests[test*TEST_W+:TEST_W] = test_reg;
    end
  endgenerate

  // Advance the root
  always @(posedge aclk) begin
    if (step_enable) begin
      if (step_init) begin
        root_reg <= root_shadow_reg;
      end else begin
        root_reg <= root_reg + {{(RX_W - STEP_W) {1'b0}}, step};
      end
    end
  end

  // Track the residual: e after step s is test s + r + s + 1, and e - r + r at a pass start
  reg [RESIDUAL_W-1:0] residual_reg;
  wire [RESIDUAL_W-1:0] residual_step = step_init ? {RESIDUAL_W{1'b0}} :
      {{(RESIDUAL_W - STEP_W) {1'b0}}, step} + {{(RESIDUAL_W - 1) {1'b0}}, 1'b1};

  always @(posedge aclk) begin
    if (step_enable) begin
      residual_reg <= base_pick[RESIDUAL_W-1:0] + {{(RESIDUAL_W - RX_W) {1'b0}}, root_operand} +
          residual_step;
    end
  end

  // Round to T/64: 4 r - 2 plus one for each of 4 e > -3 r, -r, r, 3 r
  // 64 e >= 16 (2 j + 1) r + (2 j + 1)^2 holds exactly when 4 e - (2 j + 1) r >= 1,
  // since the left side is a multiple of 16 and the square is 1 or 9.
  wire [TEST_W-1:0] residual_four = {
    {(TEST_W - RESIDUAL_W - 2) {residual_reg[RESIDUAL_W-1]}}, residual_reg, 2'b00
  };
  wire [TEST_W-1:0] root_one = {{(TEST_W - RX_W) {1'b0}}, root_reg};
  wire [TEST_W-1:0] root_two = {{(TEST_W - RX_W - 1) {1'b0}}, root_reg, 1'b0};
  wire [2*TEST_W-1:0] round_row_a = compress(residual_four, root_two, root_one, 1'b0);
  wire [2*TEST_W-1:0] round_row_b = compress(
      round_row_a[TEST_W-1:0], round_row_a[2*TEST_W-1:TEST_W], {TEST_W{1'b1}}, 1'b0
  );
  wire [2*TEST_W-1:0] round_row_c = compress(residual_four, root_one, {TEST_W{1'b1}}, 1'b0);
  wire [2*TEST_W-1:0] round_row_d = compress(residual_four, ~root_two, ~root_one, 1'b1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TEST_W-1:0] above_minus_three = round_row_b[TEST_W-1:0] + round_row_b[2*TEST_W-1:TEST_W];
  wire [TEST_W-1:0] above_minus_one = round_row_c[TEST_W-1:0] + round_row_c[2*TEST_W-1:TEST_W];
  wire [TEST_W-1:0] above_one = residual_four + ~root_one;
  wire [TEST_W-1:0] above_three = round_row_d[TEST_W-1:0] + round_row_d[2*TEST_W-1:TEST_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] half_steps = {2'b00, !above_minus_three[TEST_W-1]} +
      {2'b00, !above_minus_one[TEST_W-1]} + {2'b00, !above_one[TEST_W-1]} +
      {2'b00, !above_three[TEST_W-1]};
  wire [RX64_W-1:0] root_four = {root_reg, 2'b00};
  reg [RX64_W-1:0] rx_reg;

  always @(posedge aclk) begin
    if (advance) begin
      if (root_reg == {RX_W{1'b0}}) begin
        rx_reg <= {RX64_W{1'b0}};
      end else begin
        rx_reg <= root_four - {{(RX64_W - 2) {1'b0}}, 2'b10} + {{(RX64_W - 3) {1'b0}}, half_steps};
      end
    end
  end

  assign rx = rx_reg;
  assign weight = weight_reg;

endmodule
