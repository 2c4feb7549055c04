// Job entry checker

`include "ill_ste_defs.vh"

module ill_ste_entry #(
    parameter BMODE = 0
) (
    input wire aclk,
    input wire aresetn,
    input wire start,
    // The threshold and tag pass every value, so their bits are not read.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_JOB_W-1:0] job_data,
    // verilator lint_on UNUSEDSIGNAL
    input wire job_format,
    input wire queue_full,
    output wire done,
    output wire [`ILL_ENTRY_W-1:0] code
);

  // Build constants
  localparam SAMPLE_SHIFT = BMODE ? 0 : 1;
  localparam LEVEL_COUNTS = 1 << `ILL_LEVEL_W;
  localparam MAX_LEVELS = BMODE ? `ILL_MAX_LEVELS_BMODE : `ILL_MAX_LEVELS_RF;
  localparam [LEVEL_COUNTS-1:0] LEGAL_LEVELS = ((1 << (MAX_LEVELS + 1)) - 2);
  localparam FORMAT_BUILD = BMODE ? `ILL_FORMAT_BMODE : `ILL_FORMAT_RF;
  localparam LEVELS = 3;
  localparam STAGES = 4;

  // Arithmetic widths
  localparam LINE_BYTES_W = `ILL_SAMPLES_W + 1;
  localparam STRIDE_LOW_W = `ILL_STRIDE_W / 2;
  localparam STRIDE_HIGH_W = `ILL_STRIDE_W - STRIDE_LOW_W;
  localparam SPAN_LOW_W = `ILL_LINES_W + STRIDE_LOW_W;
  localparam SPAN_HIGH_W = `ILL_LINES_W + STRIDE_HIGH_W;
  localparam END_W = `ILL_ADDR_W + 1;
  localparam KERNELS_W = 2 * `ILL_GRID_N_W;
  localparam DEPTH_SPAN_W = `ILL_GRID_N_W + `ILL_GRID_STEP_Z_W;
  localparam LINE_SPAN_W = `ILL_GRID_N_W + `ILL_GRID_STEP_X_W;
  localparam DEPTH_END_W = DEPTH_SPAN_W + 1;
  localparam LINE_END_W = LINE_SPAN_W + 1;
  localparam RECORD_SHIFT = 3;

  // Limits at compare widths
  localparam [`ILL_LINES_W-1:0] MAX_LINES = `ILL_MAX_LINES;
  localparam [`ILL_SAMPLES_W-1:0] MIN_SAMPLES = `ILL_MIN_SAMPLES;
  localparam [`ILL_SAMPLES_W-1:0] MAX_SAMPLES = `ILL_MAX_SAMPLES;
  localparam [`ILL_GRID_N_W-1:0] MAX_GRID_N = `ILL_MAX_GRID_N;
  localparam [KERNELS_W-1:0] MAX_KERNELS = `ILL_MAX_KERNELS;
  localparam [`ILL_KA_W-1:0] MIN_KA = `ILL_MIN_KA;
  localparam [`ILL_KA_W-1:0] MAX_KA = `ILL_MAX_KA;
  localparam [`ILL_KL_W-1:0] MIN_KL = `ILL_MIN_KL;
  localparam [`ILL_SA_W-1:0] MAX_SA = `ILL_MAX_SA;
  localparam [`ILL_SL_W-1:0] MAX_SL = `ILL_MAX_SL;
  localparam [`ILL_STRAIN_WIN_W-1:0] MIN_STRAIN_WIN = `ILL_MIN_STRAIN_WIN;
  localparam [`ILL_GRID_N_W-1:0] ONE_GRID = 1;

  // Job fields
  wire [`ILL_ADDR_W-1:0] frame_a = job_data[`ILL_JOB_FRAME_A];
  wire [`ILL_ADDR_W-1:0] frame_b = job_data[`ILL_JOB_FRAME_B];
  wire [`ILL_ADDR_W-1:0] result = job_data[`ILL_JOB_RESULT];
  wire [`ILL_STRIDE_W-1:0] stride = job_data[`ILL_JOB_STRIDE];
  wire [`ILL_SAMPLES_W-1:0] samples = job_data[`ILL_JOB_SAMPLES];
  wire [`ILL_LINES_W-1:0] lines = job_data[`ILL_JOB_LINES];
  wire [`ILL_SAMPLES_W-1:0] grid_z = job_data[`ILL_JOB_GRID_Z];
  wire [`ILL_GRID_STEP_X_W-1:0] grid_x = job_data[`ILL_JOB_GRID_X];
  wire [`ILL_GRID_STEP_Z_W-1:0] step_z = job_data[`ILL_JOB_STEP_Z];
  wire [`ILL_GRID_STEP_X_W-1:0] step_x = job_data[`ILL_JOB_STEP_X];
  wire [`ILL_GRID_N_W-1:0] grid_nz = job_data[`ILL_JOB_NZ];
  wire [`ILL_GRID_N_W-1:0] grid_nx = job_data[`ILL_JOB_NX];
  wire [`ILL_LEVEL_W-1:0] levels = job_data[`ILL_JOB_LEVELS];
  wire [`ILL_STRAIN_WIN_W-1:0] strain_win = job_data[`ILL_JOB_STRAIN_WIN];
  wire [`ILL_MEAN_W-1:0] mean_window = job_data[`ILL_JOB_MEAN];

  // Decimations pass every value, so those bits of the level words are not read.
  // verilator lint_off UNUSEDSIGNAL
  wire [`ILL_LVL_W-1:0] level_word[0:LEVELS-1];
  // verilator lint_on UNUSEDSIGNAL

  assign level_word[0] = job_data[`ILL_JOB_LEVEL0];
  assign level_word[1] = job_data[`ILL_JOB_LEVEL1];
  assign level_word[2] = job_data[`ILL_JOB_LEVEL2];

  wire [LINE_BYTES_W-1:0] line_bytes = {1'b0, samples} << SAMPLE_SHIFT;

  // Stage 0: operands and the rules without arithmetic
  reg [`ILL_LINES_W-1:0] last_line_reg;
  reg [`ILL_GRID_N_W-1:0] last_row_reg;
  reg [`ILL_GRID_N_W-1:0] last_column_reg;
  reg format_fail_reg;
  reg frame_size_fail_reg;
  reg align_fail_reg;
  reg stride_fail_reg;
  reg grid_count_fail_reg;
  reg spacing_fail_reg;
  reg level_count_fail_reg;
  reg kernel_fail_reg;
  reg search_fail_reg;
  reg strain_fail_reg;
  reg mean_fail_reg;

  // Stage 1: products, the frame span in two halves of the stride
  reg [SPAN_LOW_W-1:0] frame_span_low_reg;
  reg [SPAN_HIGH_W-1:0] frame_span_high_reg;
  reg [KERNELS_W-1:0] kernels_reg;
  reg [DEPTH_SPAN_W-1:0] depth_span_reg;
  reg [LINE_SPAN_W-1:0] line_span_reg;

  // Stage 2: first sums
  reg [END_W-1:0] frame_a_span_reg;
  reg [END_W-1:0] frame_b_span_reg;
  reg [END_W-1:0] record_end_reg;
  reg [DEPTH_END_W-1:0] depth_end_reg;
  reg [LINE_END_W-1:0] line_end_reg;
  reg kernels_fail_reg;

  // Stage 3: frame ends and grid range
  reg [END_W-1:0] frame_a_end_reg;
  reg [END_W-1:0] frame_b_end_reg;
  reg record_beyond_reg;
  reg range_fail_reg;

  reg [STAGES-1:0] stage_valid_reg;
  reg done_reg;
  reg [`ILL_ENTRY_W-1:0] code_reg;

  reg kernel_fail;
  reg search_fail;
  reg mean_fail;
  reg [`ILL_ENTRY_W-1:0] code_next;
  integer level;

  // Check the fields of one level
  function level_kernel_fail;
    input [`ILL_KA_W-1:0] kernel_length;
    input [`ILL_KL_W-1:0] kernel_lines;
    begin
      level_kernel_fail = (kernel_length < MIN_KA) || (kernel_length > MAX_KA) || (kernel_lines < MIN_KL);
    end
  endfunction

  function level_search_fail;
    input [`ILL_SA_W-1:0] search_axial;
    input [`ILL_SL_W-1:0] search_lateral;
    begin
      level_search_fail = (search_axial > MAX_SA) || (search_lateral > MAX_SL);
    end
  endfunction

  // Accept only the power-of-two windows of the bmode build
  always @(*) begin
    case (mean_window)
      `ILL_MEAN_W'd16: mean_fail = 1'b0;
      `ILL_MEAN_W'd32: mean_fail = 1'b0;
      `ILL_MEAN_W'd64: mean_fail = 1'b0;
      `ILL_MEAN_W'd128: mean_fail = 1'b0;
      `ILL_MEAN_W'd256: mean_fail = 1'b0;
      default: mean_fail = (BMODE != 0);
    endcase
  end

  // Check only the used levels
  always @(*) begin
    kernel_fail = 1'b0;
    search_fail = 1'b0;
    for (level = 0; level < LEVELS; level = level + 1) begin
      if (level < levels) begin
        kernel_fail = kernel_fail ||
            level_kernel_fail(level_word[level][`ILL_LVL_KA], level_word[level][`ILL_LVL_KL]);
        search_fail = search_fail ||
            level_search_fail(level_word[level][`ILL_LVL_SA], level_word[level][`ILL_LVL_SL]);
      end
    end
  end

  // Stage 0
  always @(posedge aclk) begin
    if (start) begin
      last_line_reg <= lines - 1'b1;
      last_row_reg <= grid_nz - 1'b1;
      last_column_reg <= grid_nx - 1'b1;
      format_fail_reg <= (job_format != FORMAT_BUILD);
      frame_size_fail_reg <= (lines == {`ILL_LINES_W{1'b0}}) || (lines > MAX_LINES) ||
          (samples < MIN_SAMPLES) || (samples > MAX_SAMPLES);
      align_fail_reg <= ((BMODE == 0) && (frame_a[0] || frame_b[0] || stride[0])) ||
          (result[RECORD_SHIFT-1:0] != {RECORD_SHIFT{1'b0}});
      stride_fail_reg <= ({1'b0, stride} < {{(`ILL_STRIDE_W + 1 - LINE_BYTES_W) {1'b0}}, line_bytes});
      grid_count_fail_reg <= (grid_nz == {`ILL_GRID_N_W{1'b0}}) || (grid_nz > MAX_GRID_N) ||
          (grid_nx == {`ILL_GRID_N_W{1'b0}}) || (grid_nx > MAX_GRID_N);
      spacing_fail_reg <= ((step_z == {`ILL_GRID_STEP_Z_W{1'b0}}) && (grid_nz > ONE_GRID)) ||
          ((step_x == {`ILL_GRID_STEP_X_W{1'b0}}) && (grid_nx > ONE_GRID));
      level_count_fail_reg <= !LEGAL_LEVELS[levels];
      kernel_fail_reg <= kernel_fail;
      search_fail_reg <= search_fail;
      strain_fail_reg <= (strain_win < MIN_STRAIN_WIN);
      mean_fail_reg <= mean_fail;
    end
  end

  // Stage 1
  always @(posedge aclk) begin
    if (stage_valid_reg[0]) begin
      frame_span_low_reg <= last_line_reg * stride[STRIDE_LOW_W-1:0];
      frame_span_high_reg <= last_line_reg * stride[`ILL_STRIDE_W-1:STRIDE_LOW_W];
      kernels_reg <= grid_nz * grid_nx;
      depth_span_reg <= last_row_reg * step_z;
      line_span_reg <= last_column_reg * step_x;
    end
  end

  // Stage 2
  wire [END_W-1:0] frame_span_low = {{(END_W - SPAN_LOW_W) {1'b0}}, frame_span_low_reg};
  wire [END_W-1:0] frame_span_high = {
    {(END_W - SPAN_HIGH_W - STRIDE_LOW_W) {1'b0}}, frame_span_high_reg, {STRIDE_LOW_W{1'b0}}
  };

  always @(posedge aclk) begin
    if (stage_valid_reg[1]) begin
      frame_a_span_reg <= {1'b0, frame_a} + frame_span_low + frame_span_high;
      frame_b_span_reg <= {1'b0, frame_b} + frame_span_low + frame_span_high;
      record_end_reg <= {1'b0, result} +
          {{(END_W - KERNELS_W - RECORD_SHIFT) {1'b0}}, kernels_reg, {RECORD_SHIFT{1'b0}}};
      depth_end_reg <= {{(DEPTH_END_W - `ILL_SAMPLES_W) {1'b0}}, grid_z} + {1'b0, depth_span_reg};
      line_end_reg <= {{(LINE_END_W - `ILL_GRID_STEP_X_W) {1'b0}}, grid_x} + {1'b0, line_span_reg};
      kernels_fail_reg <= (kernels_reg > MAX_KERNELS);
    end
  end

  // Stage 3
  always @(posedge aclk) begin
    if (stage_valid_reg[2]) begin
      frame_a_end_reg <= frame_a_span_reg + {{(END_W - LINE_BYTES_W) {1'b0}}, line_bytes};
      frame_b_end_reg <= frame_b_span_reg + {{(END_W - LINE_BYTES_W) {1'b0}}, line_bytes};
      record_beyond_reg <= record_end_reg[END_W-1] && (record_end_reg[END_W-2:0] != {(END_W - 1) {1'b0}});
      range_fail_reg <= spacing_fail_reg ||
          (depth_end_reg >= {{(DEPTH_END_W - `ILL_SAMPLES_W) {1'b0}}, samples}) ||
          (line_end_reg >= {{(LINE_END_W - `ILL_LINES_W) {1'b0}}, lines});
    end
  end

  // Stage 4: report the lowest failing rule
  always @(*) begin
    code_next = `ILL_ENTRY_OK;
    if (queue_full) begin
      code_next = `ILL_ENTRY_QUEUE_FULL;
    end else if (format_fail_reg) begin
      code_next = `ILL_ENTRY_FORMAT;
    end else if (frame_size_fail_reg) begin
      code_next = `ILL_ENTRY_FRAME_SIZE;
    end else if (align_fail_reg) begin
      code_next = `ILL_ENTRY_ALIGN;
    end else if (stride_fail_reg) begin
      code_next = `ILL_ENTRY_STRIDE;
    end else if ((frame_a_end_reg[END_W-1] && (frame_a_end_reg[END_W-2:0] != {(END_W - 1) {1'b0}})) ||
                 (frame_b_end_reg[END_W-1] && (frame_b_end_reg[END_W-2:0] != {(END_W - 1) {1'b0}})) ||
                 record_beyond_reg) begin
      code_next = `ILL_ENTRY_ADDRESS;
    end else if (grid_count_fail_reg || kernels_fail_reg) begin
      code_next = `ILL_ENTRY_GRID_COUNT;
    end else if (range_fail_reg) begin
      code_next = `ILL_ENTRY_GRID_RANGE;
    end else if (level_count_fail_reg) begin
      code_next = `ILL_ENTRY_LEVEL_COUNT;
    end else if (kernel_fail_reg) begin
      code_next = `ILL_ENTRY_KERNEL;
    end else if (search_fail_reg) begin
      code_next = `ILL_ENTRY_SEARCH;
    end else if (strain_fail_reg) begin
      code_next = `ILL_ENTRY_STRAIN;
    end else if (mean_fail_reg) begin
      code_next = `ILL_ENTRY_MEAN_WINDOW;
    end
  end

  // Stage valid bits
  always @(posedge aclk) begin
    if (!aresetn) begin
      stage_valid_reg <= {STAGES{1'b0}};
      done_reg <= 1'b0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], start};
      done_reg <= stage_valid_reg[STAGES-1];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      code_reg <= `ILL_ENTRY_OK;
    end else if (stage_valid_reg[STAGES-1]) begin
      code_reg <= code_next;
    end
  end

  assign done = done_reg;
  assign code = code_reg;

endmodule
