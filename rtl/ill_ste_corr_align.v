// Correlation kernel and window alignment

`include "ill_ste_defs.vh"

module ill_ste_corr_align #(
    parameter LANES = 16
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
    output wire [`ILL_WORD_W-1:0] kernel_vector
);

  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam TAPS = `ILL_WORD_SAMPLES;
  localparam OFFSET_W = $clog2(TAPS);
  localparam WINDOW = LANES + TAPS - 1;
  localparam SEARCH_SAMPLES = `ILL_SEARCH_READ_WORDS * TAPS;
  localparam REF_SAMPLES = `ILL_REF_READ_WORDS * TAPS;
  localparam CHOICE_W = TAPS * SAMPLE_W;

  // Register the stall locally
  reg stall_reg;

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

  reg [WINDOW*SAMPLE_W-1:0] window_reg;
  reg [TAPS*SAMPLE_W-1:0] kernel_reg;

  genvar k;
  generate
    // Select the window from the three search words
    for (k = 0; k < WINDOW; k = k + 1) begin : g_window
      wire [CHOICE_W-1:0] choices = search_samples[k*SAMPLE_W+:CHOICE_W];
      wire [SAMPLE_W-1:0] sample = choices[search_offset*SAMPLE_W+:SAMPLE_W];

      always @(posedge aclk) begin
        if (!stall_reg) begin
          window_reg[k*SAMPLE_W+:SAMPLE_W] <= sample;
        end
      end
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

      always @(posedge aclk) begin
        if (!stall_reg) begin
          kernel_reg[k*SAMPLE_W+:SAMPLE_W] <= keep ? sample : {SAMPLE_W{1'b0}};
        end
      end
    end
  endgenerate

  assign window = window_reg;
  assign kernel_vector = kernel_reg;

endmodule
