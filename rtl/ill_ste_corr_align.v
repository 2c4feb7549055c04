// Correlation kernel and window alignment

`include "ill_ste_defs.vh"

module ill_ste_corr_align #(
    parameter LANES = 16,
    parameter GROUP_LANES = 2
) (
    input wire aclk,
    input wire aresetn,
    input wire stall_next,
    input wire [`ILL_SEARCH_READ_WORDS*`ILL_WORD_W-1:0] search_data,
    input wire [`ILL_REF_READ_WORDS*`ILL_WORD_W-1:0] ref_data,
    input wire [$clog2(`ILL_WORD_SAMPLES)-1:0] search_offset,
    input wire [$clog2(`ILL_WORD_SAMPLES)-1:0] ref_offset,
    input wire [$clog2(`ILL_WORD_SAMPLES)-1:0] count,
    output wire [(LANES+`ILL_WORD_SAMPLES-1)*`ILL_SAMPLE_W-1:0] window,
    output wire [`ILL_WORD_W-1:0] kernel_vector,
    output wire [((LANES+GROUP_LANES-1)/GROUP_LANES)*(GROUP_LANES+`ILL_WORD_SAMPLES-1)*`ILL_SAMPLE_W-1:0] lane_window,
    output wire [((LANES+GROUP_LANES-1)/GROUP_LANES)*`ILL_WORD_W-1:0] lane_kernel
);

  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam TAPS = `ILL_WORD_SAMPLES;
  localparam OFFSET_W = $clog2(TAPS);
  localparam WINDOW = LANES + TAPS - 1;
  localparam SEARCH_SAMPLES = `ILL_SEARCH_READ_WORDS * TAPS;
  localparam REF_SAMPLES = `ILL_REF_READ_WORDS * TAPS;
  localparam CHOICE_W = TAPS * SAMPLE_W;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam GROUP_SAMPLES = GROUP_LANES + TAPS - 1;

  // Register the stall locally
  (* keep *) reg stall_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  // The top search samples beyond the widest window and the last reference
  // sample are never selected.
  // verilator lint_off UNUSEDSIGNAL
  wire [SEARCH_SAMPLES*SAMPLE_W-1:0] search_samples = search_data;
  wire [REF_SAMPLES*SAMPLE_W-1:0] ref_samples = ref_data;
  // verilator lint_on UNUSEDSIGNAL

  // Each group of lanes multiplies from its own copy of the kernel vector
  // and of its part of the window, so that no sample drives every lane's
  // multipliers. The copies are kept apart so synthesis does not merge them
  // back into one.
  (* keep *) reg [WINDOW*SAMPLE_W-1:0] window_reg;
  (* keep *) reg [TAPS*SAMPLE_W-1:0] kernel_reg;
  wire [WINDOW*SAMPLE_W-1:0] window_next;
  wire [TAPS*SAMPLE_W-1:0] kernel_next;

  genvar k;
  genvar group;
  generate
    // Select the window from the three search words
    for (k = 0; k < WINDOW; k = k + 1) begin : g_window
      wire [CHOICE_W-1:0] choices = search_samples[k*SAMPLE_W+:CHOICE_W];

      assign window_next[k*SAMPLE_W+:SAMPLE_W] = choices[search_offset*SAMPLE_W+:SAMPLE_W];
    end

    // Select the kernel vector and zero it past the kernel end
    for (k = 0; k < TAPS; k = k + 1) begin : g_kernel
      localparam [OFFSET_W-1:0] TAP = k;
      wire [CHOICE_W-1:0] choices = ref_samples[k*SAMPLE_W+:CHOICE_W];
      wire [SAMPLE_W-1:0] sample = choices[ref_offset*SAMPLE_W+:SAMPLE_W];
      wire keep;

      if (k == 0) begin : g_always
        assign keep = 1'b1;
      end else begin : g_compare
        assign keep = (count >= TAP);
      end

      assign kernel_next[k*SAMPLE_W+:SAMPLE_W] = keep ? sample : {SAMPLE_W{1'b0}};
    end

    // Copies for the lane groups
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam FIRST = group * GROUP_LANES;
      localparam SAMPLES = (WINDOW - FIRST < GROUP_SAMPLES) ? WINDOW - FIRST : GROUP_SAMPLES;
      (* keep *) reg [SAMPLES*SAMPLE_W-1:0] lane_window_reg;
      (* keep *) reg [TAPS*SAMPLE_W-1:0] lane_kernel_reg;

      always @(posedge aclk) begin
        if (!stall_reg) begin
          lane_window_reg <= window_next[FIRST*SAMPLE_W+:SAMPLES*SAMPLE_W];
          lane_kernel_reg <= kernel_next;
        end
      end

      if (SAMPLES == GROUP_SAMPLES) begin : g_whole
        assign lane_window[group*GROUP_SAMPLES*SAMPLE_W+:GROUP_SAMPLES*SAMPLE_W] = lane_window_reg;
      end else begin : g_short
        assign lane_window[group*GROUP_SAMPLES*SAMPLE_W+:GROUP_SAMPLES*SAMPLE_W] = {
          {((GROUP_SAMPLES - SAMPLES) * SAMPLE_W) {1'b0}}, lane_window_reg
        };
      end

      assign lane_kernel[group*TAPS*SAMPLE_W+:TAPS*SAMPLE_W] = lane_kernel_reg;
    end
  endgenerate

  // Copies for the energy lanes
  always @(posedge aclk) begin
    if (!stall_reg) begin
      window_reg <= window_next;
      kernel_reg <= kernel_next;
    end
  end

  assign window = window_reg;
  assign kernel_vector = kernel_reg;

endmodule
