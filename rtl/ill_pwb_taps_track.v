// Beamformer channel position tracker

`include "ill_pwb_defs.vh"

module ill_pwb_taps_track (
    input wire aclk,
    input wire position_load,
    input wire analysis_load,
    input wire [`ILL_PWB_SAMPLES_W-1:0] samples,
    input wire row_lane1,
    input wire [`ILL_PWB_POS_W-1:0] base0,
    input wire [`ILL_PWB_POS_W-1:0] base1,
    input wire [`ILL_PWB_RX64_W-1:0] rx0,
    input wire [`ILL_PWB_RX64_W-1:0] rx1,
    input wire [`ILL_PWB_WEIGHT_W-1:0] weight0,
    input wire [`ILL_PWB_WEIGHT_W-1:0] weight1,
    input wire position_lane1,
    output wire [`ILL_PWB_TAPS_WORD_W-1:0] target,
    output wire [1:0] need,
    output wire live,
    output wire fault,
    output wire [`ILL_PWB_TAPS_TAP_W-1:0] tap0,
    output wire [`ILL_PWB_TAPS_TAP_W-1:0] tap1
);

  localparam POS_W = `ILL_PWB_POS_W;
  localparam FRAC_W = `ILL_PWB_FRAC_W;
  localparam KIDX_W = `ILL_PWB_KIDX_W;
  localparam WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam WORD_W = `ILL_PWB_TAPS_WORD_W;
  localparam TAP_W = `ILL_PWB_TAPS_TAP_W;
  localparam SELECT_W = `ILL_PWB_TAPS_SELECT_W;
  localparam SAMPLE_BITS = $clog2(`ILL_PWB_WORD_SAMPLES);
  localparam DIFF_W = KIDX_W + 1;
  localparam signed [DIFF_W-1:0] SPREAD_MAX = `ILL_PWB_WORD_SAMPLES - 1;

  // Position stage
  reg signed [KIDX_W-1:0] index0_reg;
  reg signed [KIDX_W-1:0] index1_reg;
  reg [FRAC_W-1:0] frac0_reg;
  reg [FRAC_W-1:0] frac1_reg;
  reg [WEIGHT_W-1:0] weight0_reg;
  reg [WEIGHT_W-1:0] weight1_reg;

  // Analysis stage
  reg [WORD_W-1:0] target_reg;
  reg [1:0] need_reg;
  reg live_reg;
  reg fault_reg;
  reg [TAP_W-1:0] tap0_reg;
  reg [TAP_W-1:0] tap1_reg;

  // Form both positions
  wire [POS_W-1:0] position0 = base0 + {{(POS_W - `ILL_PWB_RX64_W) {1'b0}}, rx0};
  wire [POS_W-1:0] position1 = base1 + {{(POS_W - `ILL_PWB_RX64_W) {1'b0}}, rx1};

  always @(posedge aclk) begin
    if (position_load) begin
      index0_reg  <= position0[POS_W-1:FRAC_W];
      index1_reg  <= position1[POS_W-1:FRAC_W];
      frac0_reg   <= position0[FRAC_W-1:0];
      frac1_reg   <= position1[FRAC_W-1:0];
      weight0_reg <= weight0;
      weight1_reg <= row_lane1 ? weight1 : {WEIGHT_W{1'b0}};
    end
  end

  // Compare the lanes
  wire inside0 = |weight0_reg;
  wire inside1 = |weight1_reg;
  wire signed [DIFF_W-1:0] spread = {index0_reg[KIDX_W-1], index0_reg} -
      {index1_reg[KIDX_W-1], index1_reg};
  wire lane0_lower = spread[DIFF_W-1];
  wire near = (spread <= SPREAD_MAX) && (spread >= -SPREAD_MAX);

  // Follow both lanes while they sit within one word of each other. A lane
  // outside its aperture may stray anywhere, and then only the other counts.
  wire use_both = position_lane1 && (near || (inside0 && inside1));
  wire use_lane1 = use_both ? !lane0_lower : (inside1 && !inside0);
  wire [WORD_W-1:0] lowest = use_lane1 ? index1_reg[KIDX_W-1:SAMPLE_BITS] :
      index0_reg[KIDX_W-1:SAMPLE_BITS];

  // Find the words each tap needs, relative to the lowest
  wire [1:0] base_word = lowest[1:0];
  wire [1:0] offset0 = index0_reg[SAMPLE_BITS+1:SAMPLE_BITS] - base_word;
  wire [1:0] offset1 = index1_reg[SAMPLE_BITS+1:SAMPLE_BITS] - base_word;
  wire crosses0 = &index0_reg[SAMPLE_BITS-1:0];
  wire crosses1 = &index1_reg[SAMPLE_BITS-1:0];
  wire first0 = inside0 && (offset0 == 2'd0);
  wire first1 = inside1 && (offset1 == 2'd0);
  wire second0 = inside0 && ((offset0 == 2'd1) || crosses0);
  wire second1 = inside1 && ((offset1 == 2'd1) || crosses1);
  wire beyond0 = inside0 && (offset0[1] || ((offset0 == 2'd1) && crosses0));
  wire beyond1 = inside1 && (offset1[1] || ((offset1 == 2'd1) && crosses1));

  // Find samples outside the recording
  wire signed [DIFF_W-1:0] last_sample = {{(DIFF_W - `ILL_PWB_SAMPLES_W) {1'b0}}, samples} - 1'b1;
  wire signed [DIFF_W-1:0] wide0 = {index0_reg[KIDX_W-1], index0_reg};
  wire signed [DIFF_W-1:0] wide1 = {index1_reg[KIDX_W-1], index1_reg};
  wire outside0 = wide0[DIFF_W-1] || (wide0 > last_sample);
  wire outside1 = wide1[DIFF_W-1] || (wide1 > last_sample);
  wire outside_next0 = (wide0 < -1) || (wide0 >= last_sample);
  wire outside_next1 = (wide1 < -1) || (wide1 >= last_sample);

  always @(posedge aclk) begin
    if (analysis_load) begin
      target_reg <= lowest;
      need_reg   <= {second0 || second1, first0 || first1};
      live_reg   <= inside0 || inside1;
      fault_reg  <= beyond0 || beyond1 || (inside0 && inside1 && !near);
      tap0_reg   <= {outside_next0, outside0, weight0_reg, frac0_reg, index0_reg[SELECT_W-1:0]};
      tap1_reg   <= {outside_next1, outside1, weight1_reg, frac1_reg, index1_reg[SELECT_W-1:0]};
    end
  end

  assign target = target_reg;
  assign need   = need_reg;
  assign live   = live_reg;
  assign fault  = fault_reg;
  assign tap0   = tap0_reg;
  assign tap1   = tap1_reg;

endmodule
