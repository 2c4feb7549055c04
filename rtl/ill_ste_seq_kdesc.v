// Kernel descriptors

`include "ill_ste_defs.vh"

module ill_ste_seq_kdesc (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire issue_enable,

    // Kernels in tile order
    input wire s_stash_valid,
    output wire s_stash_ready,
    input wire [`ILL_KERNEL_IDX_W-1:0] s_stash_index,
    input wire [`ILL_SAMPLES_W-1:0] s_stash_ref_z,
    input wire [`ILL_LINES_W-1:0] s_stash_ref_x,
    input wire [`ILL_KA_W-1:0] s_stash_ka,
    input wire [`ILL_KL_W-1:0] s_stash_kl,
    input wire [`ILL_SAMPLES_W-1:0] s_stash_search_z,
    input wire [`ILL_LINES_W-1:0] s_stash_search_x,
    input wire [`ILL_LAG_A_W-1:0] s_stash_a_lo,
    input wire [`ILL_LAG_A_W-1:0] s_stash_a_hi,
    input wire [`ILL_LAG_L_W-1:0] s_stash_l_lo,
    input wire [`ILL_LAG_L_W-1:0] s_stash_l_hi,
    input wire [`ILL_CENTRE_A_W-1:0] s_stash_centre_a,
    input wire [`ILL_CENTRE_L_W-1:0] s_stash_centre_l,
    input wire s_stash_empty,

    // Issued tiles
    input wire s_issued_valid,
    output wire s_issued_ready,
    input wire s_issued_half,
    input wire [$clog2(`ILL_TILE_MAX_KERNELS+1)-1:0] s_issued_count,
    input wire [`ILL_SAMPLES_W-1:0] s_issued_ref_start,
    input wire [`ILL_PITCH_W-1:0] s_issued_ref_pitch,
    input wire [`ILL_LINES_W-1:0] s_issued_ref_line,
    input wire [`ILL_SAMPLES_W-1:0] s_issued_search_start,
    input wire [`ILL_PITCH_W-1:0] s_issued_search_pitch,
    input wire [`ILL_LINES_W-1:0] s_issued_search_line,

    // Fills
    input wire fill_done,
    input wire fill_done_search,
    input wire fill_done_half,

    // Correlation array
    output wire m_kdesc_valid,
    input wire m_kdesc_ready,
    output wire [`ILL_KD_W-1:0] m_kdesc_data
);

  localparam ZU = `ILL_SAMPLES_W;
  localparam XU = `ILL_LINES_W;
  localparam PW = `ILL_PITCH_W;
  localparam COUNT_W = $clog2(`ILL_TILE_MAX_KERNELS + 1);
  localparam WORD_SHIFT = $clog2(`ILL_WORD_SAMPLES);
  localparam LINE_WORDS_W = XU + PW;

  // Kernels wait here until their tile is filled. The queue holds the tile
  // being filled and one more planned behind it.
  localparam STASH_DEPTH = 2 * `ILL_TILE_MAX_KERNELS;
  localparam STASH_W = `ILL_KERNEL_IDX_W + 2 * ZU + 2 * XU + `ILL_KA_W + `ILL_KL_W + 2 * `ILL_LAG_A_W + 2 * `ILL_LAG_L_W + `ILL_CENTRE_A_W + `ILL_CENTRE_L_W + 1;

  // One issued tile per half
  localparam ISSUED_DEPTH = 2;
  localparam ISSUED_W = 1 + COUNT_W + 2 * (ZU + PW + XU);

  // Descriptors of two tiles
  localparam KDESC_DEPTH = 2 * `ILL_TILE_MAX_KERNELS;

  // Queue the kernels
  wire stash_valid;
  wire stash_pop;
  wire [STASH_W-1:0] stash_head;

  // Kernels are counted through their tiles, not through the queue.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(STASH_DEPTH+1)-1:0] stash_count_unused;
  wire [$clog2(ISSUED_DEPTH+1)-1:0] issued_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  ill_fifo #(
      .WIDTH(STASH_W),
      .DEPTH(STASH_DEPTH)
  ) u_stash_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(s_stash_valid),
      .s_ready(s_stash_ready),
      .s_data({
        s_stash_index,
        s_stash_ref_z,
        s_stash_ref_x,
        s_stash_ka,
        s_stash_kl,
        s_stash_search_z,
        s_stash_search_x,
        s_stash_a_lo,
        s_stash_a_hi,
        s_stash_l_lo,
        s_stash_l_hi,
        s_stash_centre_a,
        s_stash_centre_l,
        s_stash_empty
      }),
      .m_valid(stash_valid),
      .m_ready(stash_pop),
      .m_data(stash_head),
      .count(stash_count_unused)
  );

  wire [`ILL_KERNEL_IDX_W-1:0] kernel_index;
  wire [ZU-1:0] kernel_ref_z;
  wire [XU-1:0] kernel_ref_x;
  wire [`ILL_KA_W-1:0] kernel_ka;
  wire [`ILL_KL_W-1:0] kernel_kl;
  wire [ZU-1:0] kernel_search_z;
  wire [XU-1:0] kernel_search_x;
  wire [`ILL_LAG_A_W-1:0] kernel_a_lo;
  wire [`ILL_LAG_A_W-1:0] kernel_a_hi;
  wire [`ILL_LAG_L_W-1:0] kernel_l_lo;
  wire [`ILL_LAG_L_W-1:0] kernel_l_hi;
  wire [`ILL_CENTRE_A_W-1:0] kernel_centre_a;
  wire [`ILL_CENTRE_L_W-1:0] kernel_centre_l;
  wire kernel_empty;
  assign {kernel_index, kernel_ref_z, kernel_ref_x, kernel_ka, kernel_kl, kernel_search_z, kernel_search_x, kernel_a_lo, kernel_a_hi, kernel_l_lo, kernel_l_hi, kernel_centre_a, kernel_centre_l, kernel_empty} = stash_head;

  // Queue the issued tiles
  wire issued_valid;
  wire issued_pop;
  wire [ISSUED_W-1:0] issued_head;

  ill_fifo #(
      .WIDTH(ISSUED_W),
      .DEPTH(ISSUED_DEPTH)
  ) u_issued_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(s_issued_valid),
      .s_ready(s_issued_ready),
      .s_data({
        s_issued_half,
        s_issued_count,
        s_issued_ref_start,
        s_issued_ref_pitch,
        s_issued_ref_line,
        s_issued_search_start,
        s_issued_search_pitch,
        s_issued_search_line
      }),
      .m_valid(issued_valid),
      .m_ready(issued_pop),
      .m_data(issued_head),
      .count(issued_count_unused)
  );

  wire head_half;
  wire [COUNT_W-1:0] head_count;
  wire [ZU-1:0] head_ref_start;
  wire [PW-1:0] head_ref_pitch;
  wire [XU-1:0] head_ref_line;
  wire [ZU-1:0] head_search_start;
  wire [PW-1:0] head_search_pitch;
  wire [XU-1:0] head_search_line;
  assign {head_half, head_count, head_ref_start, head_ref_pitch, head_ref_line, head_search_start, head_search_pitch, head_search_line} = issued_head;

  // Note finished fills per half
  reg [1:0] ref_done_reg;
  reg [1:0] search_done_reg;

  // Tile being emitted
  reg emitting_reg;
  reg [COUNT_W-1:0] remaining_reg;
  reg half_reg;
  reg [ZU-1:0] ref_start_reg;
  reg [PW-1:0] ref_pitch_reg;
  reg [XU-1:0] ref_line_reg;
  reg [ZU-1:0] search_start_reg;
  reg [PW-1:0] search_pitch_reg;
  reg [XU-1:0] search_line_reg;

  wire advance;
  wire head_filled = ref_done_reg[head_half] && search_done_reg[head_half];
  assign issued_pop = !emitting_reg && issued_valid && head_filled && issue_enable;
  assign stash_pop  = emitting_reg && stash_valid && advance;
  wire emit_last = (remaining_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      ref_done_reg <= 2'b00;
      search_done_reg <= 2'b00;
    end else begin
      if (issued_pop) begin
        ref_done_reg[head_half] <= 1'b0;
        search_done_reg[head_half] <= 1'b0;
      end
      if (fill_done && !fill_done_search) begin
        ref_done_reg[fill_done_half] <= 1'b1;
      end
      if (fill_done && fill_done_search) begin
        search_done_reg[fill_done_half] <= 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      emitting_reg  <= 1'b0;
      remaining_reg <= {COUNT_W{1'b0}};
    end else if (issued_pop) begin
      emitting_reg  <= 1'b1;
      remaining_reg <= head_count;
    end else if (stash_pop) begin
      remaining_reg <= remaining_reg - 1'b1;
      if (emit_last) begin
        emitting_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (issued_pop) begin
      half_reg <= head_half;
      ref_start_reg <= head_ref_start;
      ref_pitch_reg <= head_ref_pitch;
      ref_line_reg <= head_ref_line;
      search_start_reg <= head_search_start;
      search_pitch_reg <= head_search_pitch;
      search_line_reg <= head_search_line;
    end
  end

  // Place the kernel in its tile
  localparam PASS_W = `ILL_KERNEL_IDX_W + `ILL_KA_W + `ILL_KL_W + 2 * `ILL_LAG_A_W + 2 * `ILL_LAG_L_W + `ILL_CENTRE_A_W + `ILL_CENTRE_L_W + 1;

  reg t1_valid_reg;
  reg t2_valid_reg;
  reg t3_valid_reg;
  reg t1_last_reg;
  reg t2_last_reg;
  reg t1_half_reg;
  reg t2_half_reg;
  reg [PASS_W-1:0] t1_pass_reg;
  reg [PASS_W-1:0] t2_pass_reg;
  reg [PW-1:0] t1_ref_pitch_reg;
  reg [PW-1:0] t2_ref_pitch_reg;
  reg [PW-1:0] t1_search_pitch_reg;
  reg [PW-1:0] t2_search_pitch_reg;
  reg [ZU-1:0] t1_ref_rel_reg;
  reg [XU-1:0] t1_ref_lines_reg;
  reg [ZU-1:0] t1_search_rel_reg;
  reg [XU-1:0] t1_search_lines_reg;
  reg [ZU-1:0] t2_ref_rel_reg;
  reg [LINE_WORDS_W-1:0] t2_ref_words_reg;
  reg [ZU-1:0] t2_search_rel_reg;
  reg [LINE_WORDS_W-1:0] t2_search_words_reg;
  reg [`ILL_KD_W-1:0] t3_kdesc_reg;

  wire kdesc_push_ready;
  assign advance = !t3_valid_reg || kdesc_push_ready;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      t1_valid_reg <= 1'b0;
      t2_valid_reg <= 1'b0;
      t3_valid_reg <= 1'b0;
    end else if (advance) begin
      t1_valid_reg <= stash_pop;
      t2_valid_reg <= t1_valid_reg;
      t3_valid_reg <= t2_valid_reg;
    end
  end

  // Take offsets from the tile corner
  always @(posedge aclk) begin
    if (advance) begin
      t1_last_reg <= emit_last;
      t1_half_reg <= half_reg;
      t1_pass_reg <= {
        kernel_index,
        kernel_ka,
        kernel_kl,
        kernel_a_lo,
        kernel_a_hi,
        kernel_l_lo,
        kernel_l_hi,
        kernel_centre_a,
        kernel_centre_l,
        kernel_empty
      };
      t1_ref_pitch_reg <= ref_pitch_reg;
      t1_search_pitch_reg <= search_pitch_reg;
      t1_ref_rel_reg <= kernel_ref_z - ref_start_reg;
      t1_ref_lines_reg <= kernel_ref_x - ref_line_reg;
      t1_search_rel_reg <= kernel_search_z - search_start_reg;
      t1_search_lines_reg <= kernel_search_x - search_line_reg;
    end
  end

  // Scale the line offsets by the pitch
  always @(posedge aclk) begin
    if (advance) begin
      t2_last_reg <= t1_last_reg;
      t2_half_reg <= t1_half_reg;
      t2_pass_reg <= t1_pass_reg;
      t2_ref_pitch_reg <= t1_ref_pitch_reg;
      t2_search_pitch_reg <= t1_search_pitch_reg;
      t2_ref_rel_reg <= t1_ref_rel_reg;
      t2_search_rel_reg <= t1_search_rel_reg;
      t2_ref_words_reg <= t1_ref_lines_reg * t1_ref_pitch_reg;
      t2_search_words_reg <= t1_search_lines_reg * t1_search_pitch_reg;
    end
  end

  // Form the descriptor
  wire [`ILL_KERNEL_IDX_W-1:0] t2_index;
  wire [`ILL_KA_W-1:0] t2_ka;
  wire [`ILL_KL_W-1:0] t2_kl;
  wire [`ILL_LAG_A_W-1:0] t2_a_lo;
  wire [`ILL_LAG_A_W-1:0] t2_a_hi;
  wire [`ILL_LAG_L_W-1:0] t2_l_lo;
  wire [`ILL_LAG_L_W-1:0] t2_l_hi;
  wire [`ILL_CENTRE_A_W-1:0] t2_centre_a;
  wire [`ILL_CENTRE_L_W-1:0] t2_centre_l;
  wire t2_empty;
  assign {t2_index, t2_ka, t2_kl, t2_a_lo, t2_a_hi, t2_l_lo, t2_l_hi, t2_centre_a, t2_centre_l, t2_empty} = t2_pass_reg;

  // Word addresses of a tile that passed the fit check stay below the
  // half size, so the top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINE_WORDS_W-1:0] ref_word = t2_ref_words_reg + {{(LINE_WORDS_W - ZU + WORD_SHIFT) {1'b0}}, t2_ref_rel_reg[ZU-1:WORD_SHIFT]};
  wire [LINE_WORDS_W-1:0] search_word = t2_search_words_reg + {{(LINE_WORDS_W - ZU + WORD_SHIFT) {1'b0}}, t2_search_rel_reg[ZU-1:WORD_SHIFT]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (advance) begin
      t3_kdesc_reg[`ILL_KD_INDEX] <= t2_index;
      t3_kdesc_reg[`ILL_KD_HALF] <= t2_half_reg;
      t3_kdesc_reg[`ILL_KD_REF_WORD] <= ref_word[`ILL_REF_ADDR_W-1:0];
      t3_kdesc_reg[`ILL_KD_REF_OFFSET] <= t2_ref_rel_reg[WORD_SHIFT-1:0];
      t3_kdesc_reg[`ILL_KD_REF_PITCH] <= t2_ref_pitch_reg;
      t3_kdesc_reg[`ILL_KD_KA] <= t2_ka;
      t3_kdesc_reg[`ILL_KD_KL] <= t2_kl;
      t3_kdesc_reg[`ILL_KD_SEARCH_WORD] <= search_word[`ILL_SEARCH_ADDR_W-1:0];
      t3_kdesc_reg[`ILL_KD_SEARCH_OFFSET] <= t2_search_rel_reg[WORD_SHIFT-1:0];
      t3_kdesc_reg[`ILL_KD_SEARCH_PITCH] <= t2_search_pitch_reg;
      t3_kdesc_reg[`ILL_KD_A_LO] <= t2_a_lo;
      t3_kdesc_reg[`ILL_KD_A_HI] <= t2_a_hi;
      t3_kdesc_reg[`ILL_KD_L_LO] <= t2_l_lo;
      t3_kdesc_reg[`ILL_KD_L_HI] <= t2_l_hi;
      t3_kdesc_reg[`ILL_KD_CENTRE_A] <= t2_centre_a;
      t3_kdesc_reg[`ILL_KD_CENTRE_L] <= t2_centre_l;
      t3_kdesc_reg[`ILL_KD_EMPTY] <= t2_empty;
      t3_kdesc_reg[`ILL_KD_TILE_LAST] <= t2_last_reg;
    end
  end

  // Queue the descriptors
  wire kdesc_valid;
  wire kdesc_pop;
  wire [`ILL_KD_W-1:0] kdesc_head;

  // Two tiles at most are filled and not yet released, so the queue never
  // fills. Its ready still holds the pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(KDESC_DEPTH+1)-1:0] kdesc_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  ill_fifo #(
      .WIDTH(`ILL_KD_W),
      .DEPTH(KDESC_DEPTH)
  ) u_kdesc_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(t3_valid_reg),
      .s_ready(kdesc_push_ready),
      .s_data(t3_kdesc_reg),
      .m_valid(kdesc_valid),
      .m_ready(kdesc_pop),
      .m_data(kdesc_head),
      .count(kdesc_count_unused)
  );

  // Stop presenting new descriptors after an error, but hold one that is
  // already presented until it is taken.
  reg  presented_reg;
  wire present = kdesc_valid && (issue_enable || presented_reg);
  assign kdesc_pop = present && m_kdesc_ready;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      presented_reg <= 1'b0;
    end else begin
      presented_reg <= present && !m_kdesc_ready;
    end
  end

  assign m_kdesc_valid = present;
  assign m_kdesc_data  = kdesc_head;

endmodule
