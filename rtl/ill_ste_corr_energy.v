// Window and kernel energy lanes

`include "ill_ste_defs.vh"

module ill_ste_corr_energy #(
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,
    input wire stall_next,
    input wire [(LANES+`ILL_WORD_SAMPLES-1)*`ILL_SAMPLE_W-1:0] window,
    input wire [`ILL_WORD_W-1:0] kernel_vector,
    input wire [$clog2(`ILL_WORD_SAMPLES)-1:0] count_early,
    input wire accumulate,
    input wire group_first,
    input wire kernel_first,
    output wire [LANES*`ILL_ACC_W-1:0] energy,
    output wire [`ILL_ACC_W-1:0] kernel_energy
);

  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam TAPS = `ILL_WORD_SAMPLES;
  localparam OFFSET_W = $clog2(TAPS);
  localparam WINDOW = LANES + TAPS - 1;
  localparam ACC_W = `ILL_ACC_W;
  localparam SQUARE_W = 2 * SAMPLE_W;
  localparam QUAD_W = SQUARE_W + 2;
  localparam SUM_W = SQUARE_W + 4;
  localparam QUAD = 4;
  localparam QUADS = 4;

  // Register the stall locally
  (* keep *) reg stall_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  // Square the window and the kernel vector
  reg [WINDOW*SQUARE_W-1:0] square_reg;
  reg [  TAPS*SQUARE_W-1:0] kernel_square_reg;

  genvar k;
  generate
    for (k = 0; k < WINDOW; k = k + 1) begin : g_square
      wire signed [SAMPLE_W-1:0] sample = window[k*SAMPLE_W+:SAMPLE_W];
      wire signed [SQUARE_W-1:0] square = sample * sample;

      always @(posedge aclk) begin
        if (!stall_reg) begin
          square_reg[k*SQUARE_W+:SQUARE_W] <= square;
        end
      end
    end

    for (k = 0; k < TAPS; k = k + 1) begin : g_kernel_square
      wire signed [SAMPLE_W-1:0] sample = kernel_vector[k*SAMPLE_W+:SAMPLE_W];
      wire signed [SQUARE_W-1:0] square = sample * sample;

      always @(posedge aclk) begin
        if (!stall_reg) begin
          kernel_square_reg[k*SQUARE_W+:SQUARE_W] <= square;
        end
      end
    end
  endgenerate

  // Prefix sums within blocks of four, then sixteen. Each level adds the
  // last sum of the lower half-block to every position of the upper half.
  // The second stage adds its up to four terms in one sum, so that no
  // position waits for the eight-sample prefix of another.
  wire [WINDOW*QUAD_W-1:0] pair_prefix;
  wire [WINDOW*QUAD_W-1:0] quad_prefix;
  wire [ WINDOW*SUM_W-1:0] block_prefix;
  reg  [WINDOW*QUAD_W-1:0] quad_prefix_reg;
  reg  [ WINDOW*SUM_W-1:0] block_prefix_reg;

  generate
    for (k = 0; k < WINDOW; k = k + 1) begin : g_prefix
      wire [QUAD_W-1:0] square = {2'b00, square_reg[k*SQUARE_W+:SQUARE_W]};
      wire [ SUM_W-1:0] quad = {2'b00, quad_prefix_reg[k*QUAD_W+:QUAD_W]};
      wire [ SUM_W-1:0] quad_below;
      wire [ SUM_W-1:0] octet_below;

      if (((k >> 0) & 1) == 1) begin : g_add1
        assign pair_prefix[k*QUAD_W+:QUAD_W] = square + {2'b00, square_reg[(k-1)*SQUARE_W+:SQUARE_W]};
      end else begin : g_pass1
        assign pair_prefix[k*QUAD_W+:QUAD_W] = square;
      end

      if (((k >> 1) & 1) == 1) begin : g_add2
        assign quad_prefix[k*QUAD_W+:QUAD_W] = pair_prefix[k*QUAD_W+:QUAD_W] + pair_prefix[(((k>>1)<<1)-1)*QUAD_W+:QUAD_W];
      end else begin : g_pass2
        assign quad_prefix[k*QUAD_W+:QUAD_W] = pair_prefix[k*QUAD_W+:QUAD_W];
      end

      // Quad total below in the same eight
      if (((k >> 2) & 1) == 1) begin : g_add4
        assign quad_below = {2'b00, quad_prefix_reg[(((k>>2)<<2)-1)*QUAD_W+:QUAD_W]};
      end else begin : g_pass4
        assign quad_below = {SUM_W{1'b0}};
      end

      // Eight-sample total below in the same sixteen
      if (((k >> 3) & 1) == 1) begin : g_add8
        assign octet_below = {2'b00, quad_prefix_reg[(((k>>3)<<3)-1)*QUAD_W+:QUAD_W]} +
            {2'b00, quad_prefix_reg[(((k>>3)<<3)-5)*QUAD_W+:QUAD_W]};
      end else begin : g_pass8
        assign octet_below = {SUM_W{1'b0}};
      end

      assign block_prefix[k*SUM_W+:SUM_W] = quad + quad_below + octet_below;
    end
  endgenerate

  always @(posedge aclk) begin
    if (!stall_reg) begin
      quad_prefix_reg  <= quad_prefix;
      block_prefix_reg <= block_prefix;
    end
  end

  // Difference per lane over its valid samples. Lane n covers window
  // samples n to n + count, and a sum reaching the second block of sixteen
  // adds the first block's total. Each lane decodes its own copy of the
  // count one stage early, because a shared count would drive every lane's
  // sixteen-way choice and miss the clock. The copies are kept apart so
  // synthesis does not merge them back into one.
  reg [LANES*SUM_W-1:0] lane_sum_reg;
  wire [SUM_W-1:0] block_total = block_prefix_reg[(TAPS-1)*SUM_W+:SUM_W];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [OFFSET_W:0] LANE_INDEX = lane;
      wire [TAPS*SUM_W-1:0] choices = block_prefix_reg[lane*SUM_W+:TAPS*SUM_W];
      wire [OFFSET_W:0] reach = LANE_INDEX + {1'b0, count_early};
      (* keep *) reg [TAPS-1:0] select_reg;
      (* keep *) reg carry_reg;
      reg [SUM_W-1:0] upper;
      wire [SUM_W-1:0] carry = carry_reg ? block_total : {SUM_W{1'b0}};
      wire [SUM_W-1:0] lower;
      integer choice;

      // Decode the count for this lane
      always @(posedge aclk) begin
        if (!stall_reg) begin
          select_reg <= {{(TAPS - 1) {1'b0}}, 1'b1} << count_early;
          carry_reg  <= reach[OFFSET_W];
        end
      end

      // Pick the prefix at the end of the lane
      always @(*) begin
        upper = {SUM_W{1'b0}};
        for (choice = 0; choice < TAPS; choice = choice + 1) begin
          upper = upper | (choices[choice*SUM_W+:SUM_W] & {SUM_W{select_reg[choice]}});
        end
      end

      if (lane == 0) begin : g_first
        assign lower = {SUM_W{1'b0}};
      end else begin : g_rest
        assign lower = block_prefix_reg[(lane-1)*SUM_W+:SUM_W];
      end

      always @(posedge aclk) begin
        if (!stall_reg) begin
          lane_sum_reg[lane*SUM_W+:SUM_W] <= upper + carry - lower;
        end
      end
    end
  endgenerate

  // Kernel energy tree, delayed to line up with the lanes
  reg [QUADS*QUAD_W-1:0] kernel_quad_reg;
  reg [SUM_W-1:0] kernel_sum_reg;
  reg [SUM_W-1:0] kernel_delay_reg;
  integer q;

  always @(posedge aclk) begin
    if (!stall_reg) begin
      for (q = 0; q < QUADS; q = q + 1) begin
        kernel_quad_reg[q*QUAD_W+:QUAD_W] <= {2'b00, kernel_square_reg[(QUAD*q)*SQUARE_W+:SQUARE_W]}
            + {2'b00, kernel_square_reg[(QUAD*q+1)*SQUARE_W+:SQUARE_W]}
            + {2'b00, kernel_square_reg[(QUAD*q+2)*SQUARE_W+:SQUARE_W]}
            + {2'b00, kernel_square_reg[(QUAD*q+3)*SQUARE_W+:SQUARE_W]};
      end
      kernel_sum_reg <= {2'b00, kernel_quad_reg[0*QUAD_W+:QUAD_W]}
          + {2'b00, kernel_quad_reg[1*QUAD_W+:QUAD_W]}
          + {2'b00, kernel_quad_reg[2*QUAD_W+:QUAD_W]}
          + {2'b00, kernel_quad_reg[3*QUAD_W+:QUAD_W]};
      kernel_delay_reg <= kernel_sum_reg;
    end
  end

  // Accumulate the window energy of every lane
  reg  [LANES*ACC_W-1:0] energy_acc_reg;
  wire [LANES*ACC_W-1:0] energy_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_accumulate
      wire [ACC_W-1:0] base = group_first ? {ACC_W{1'b0}} : energy_acc_reg[lane*ACC_W+:ACC_W];
      wire [ACC_W-1:0] sum = {{(ACC_W - SUM_W) {1'b0}}, lane_sum_reg[lane*SUM_W+:SUM_W]};

      assign energy_next[lane*ACC_W+:ACC_W] = base + sum;
    end
  endgenerate

  always @(posedge aclk) begin
    if (!stall_reg && accumulate) begin
      energy_acc_reg <= energy_next;
    end
  end

  // Accumulate kernel energy over the first group only, then hold it
  reg  [ACC_W-1:0] kernel_acc_reg;
  wire [ACC_W-1:0] kernel_base = group_first ? {ACC_W{1'b0}} : kernel_acc_reg;
  wire [ACC_W-1:0] kernel_next = kernel_base + {{(ACC_W - SUM_W) {1'b0}}, kernel_delay_reg};

  always @(posedge aclk) begin
    if (!stall_reg && accumulate && kernel_first) begin
      kernel_acc_reg <= kernel_next;
    end
  end

  assign energy = energy_next;
  assign kernel_energy = kernel_first ? kernel_next : kernel_acc_reg;

endmodule
