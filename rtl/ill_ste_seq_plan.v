// Tile planner

`include "ill_ste_defs.vh"

module ill_ste_seq_plan (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // Kernel geometry
    input wire s_kernel_valid,
    output wire s_kernel_ready,
    input wire [`ILL_KERNEL_IDX_W-1:0] s_kernel_index,
    input wire [`ILL_SAMPLES_W-1:0] s_kernel_ref_z0,
    input wire [`ILL_SAMPLES_W-1:0] s_kernel_ref_z1,
    input wire [`ILL_LINES_W-1:0] s_kernel_ref_x0,
    input wire [`ILL_LINES_W-1:0] s_kernel_ref_x1,
    input wire [`ILL_KA_W-1:0] s_kernel_ka,
    input wire [`ILL_KL_W-1:0] s_kernel_kl,
    input wire [`ILL_SAMPLES_W-1:0] s_kernel_search_z0,
    input wire [`ILL_SAMPLES_W-1:0] s_kernel_search_z1,
    input wire [`ILL_LINES_W-1:0] s_kernel_search_x0,
    input wire [`ILL_LINES_W-1:0] s_kernel_search_x1,
    input wire [`ILL_LAG_A_W-1:0] s_kernel_a_lo,
    input wire [`ILL_LAG_A_W-1:0] s_kernel_a_hi,
    input wire [`ILL_LAG_L_W-1:0] s_kernel_l_lo,
    input wire [`ILL_LAG_L_W-1:0] s_kernel_l_hi,
    input wire [`ILL_CENTRE_A_W-1:0] s_kernel_centre_a,
    input wire [`ILL_CENTRE_L_W-1:0] s_kernel_centre_l,
    input wire s_kernel_empty,
    input wire s_kernel_column_last,

    // Kernels in tile order
    output wire m_stash_valid,
    input wire m_stash_ready,
    output wire [`ILL_KERNEL_IDX_W-1:0] m_stash_index,
    output wire [`ILL_SAMPLES_W-1:0] m_stash_ref_z,
    output wire [`ILL_LINES_W-1:0] m_stash_ref_x,
    output wire [`ILL_KA_W-1:0] m_stash_ka,
    output wire [`ILL_KL_W-1:0] m_stash_kl,
    output wire [`ILL_SAMPLES_W-1:0] m_stash_search_z,
    output wire [`ILL_LINES_W-1:0] m_stash_search_x,
    output wire [`ILL_LAG_A_W-1:0] m_stash_a_lo,
    output wire [`ILL_LAG_A_W-1:0] m_stash_a_hi,
    output wire [`ILL_LAG_L_W-1:0] m_stash_l_lo,
    output wire [`ILL_LAG_L_W-1:0] m_stash_l_hi,
    output wire [`ILL_CENTRE_A_W-1:0] m_stash_centre_a,
    output wire [`ILL_CENTRE_L_W-1:0] m_stash_centre_l,
    output wire m_stash_empty,

    // Closed tiles
    output wire m_tile_valid,
    input wire m_tile_ready,
    output wire [$clog2(`ILL_TILE_MAX_KERNELS+1)-1:0] m_tile_count,
    output wire [`ILL_SAMPLES_W-1:0] m_tile_ref_start,
    output wire [`ILL_PITCH_W-1:0] m_tile_ref_pitch,
    output wire [`ILL_LINES_W-1:0] m_tile_ref_line,
    output wire [`ILL_LINES_W-1:0] m_tile_ref_lines,
    output wire [`ILL_SAMPLES_W-1:0] m_tile_search_start,
    output wire [`ILL_PITCH_W-1:0] m_tile_search_pitch,
    output wire [`ILL_LINES_W-1:0] m_tile_search_line,
    output wire [`ILL_LINES_W-1:0] m_tile_search_lines
);

  localparam ZU = `ILL_SAMPLES_W;
  localparam XU = `ILL_LINES_W;
  localparam PW = `ILL_PITCH_W;
  localparam WORD_SHIFT = $clog2(`ILL_WORD_SAMPLES);
  localparam AREA_W = `ILL_PITCH_W + `ILL_LINES_W;
  localparam COUNT_W = $clog2(`ILL_TILE_MAX_KERNELS + 1);
  localparam [COUNT_W-1:0] COUNT_MAX = `ILL_TILE_MAX_KERNELS;
  localparam [AREA_W-1:0] REF_AREA_MAX = `ILL_REF_WORDS;
  localparam [AREA_W-1:0] SEARCH_AREA_MAX = `ILL_SEARCH_WORDS;

  // Phases of one kernel
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_TAKE = 2'd0;
  localparam [PHASE_W-1:0] PHASE_SPAN = 2'd1;
  localparam [PHASE_W-1:0] PHASE_AREA = 2'd2;
  localparam [PHASE_W-1:0] PHASE_DECIDE = 2'd3;

  reg [PHASE_W-1:0] phase_reg;

  // Kernel being placed
  reg [`ILL_KERNEL_IDX_W-1:0] index_reg;
  reg [ZU-1:0] ref_z0_reg;
  reg [ZU-1:0] ref_z1_reg;
  reg [XU-1:0] ref_x0_reg;
  reg [XU-1:0] ref_x1_reg;
  reg [`ILL_KA_W-1:0] ka_reg;
  reg [`ILL_KL_W-1:0] kl_reg;
  reg [ZU-1:0] search_z0_reg;
  reg [ZU-1:0] search_z1_reg;
  reg [XU-1:0] search_x0_reg;
  reg [XU-1:0] search_x1_reg;
  reg [`ILL_LAG_A_W-1:0] a_lo_reg;
  reg [`ILL_LAG_A_W-1:0] a_hi_reg;
  reg [`ILL_LAG_L_W-1:0] l_lo_reg;
  reg [`ILL_LAG_L_W-1:0] l_hi_reg;
  reg [`ILL_CENTRE_A_W-1:0] centre_a_reg;
  reg [`ILL_CENTRE_L_W-1:0] centre_l_reg;
  reg empty_reg;
  reg column_last_reg;

  // Candidate tile with the kernel added
  reg [ZU-1:0] cand_ref_z0_reg;
  reg [ZU-1:0] cand_ref_z1_reg;
  reg [XU-1:0] cand_ref_x0_reg;
  reg [XU-1:0] cand_ref_x1_reg;
  reg [ZU-1:0] cand_search_z0_reg;
  reg [ZU-1:0] cand_search_z1_reg;
  reg [XU-1:0] cand_search_x0_reg;
  reg [XU-1:0] cand_search_x1_reg;
  reg [PW-1:0] cand_ref_pitch_reg;
  reg [XU-1:0] cand_ref_lines_reg;
  reg [PW-1:0] cand_search_pitch_reg;
  reg [XU-1:0] cand_search_lines_reg;
  reg [AREA_W-1:0] cand_ref_area_reg;
  reg [AREA_W-1:0] cand_search_area_reg;

  // Open tile
  reg open_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [ZU-1:0] tile_ref_z0_reg;
  reg [ZU-1:0] tile_ref_z1_reg;
  reg [XU-1:0] tile_ref_x0_reg;
  reg [XU-1:0] tile_ref_x1_reg;
  reg [ZU-1:0] tile_search_z0_reg;
  reg [ZU-1:0] tile_search_z1_reg;
  reg [XU-1:0] tile_search_x0_reg;
  reg [XU-1:0] tile_search_x1_reg;
  reg [PW-1:0] tile_ref_pitch_reg;
  reg [XU-1:0] tile_ref_lines_reg;
  reg [PW-1:0] tile_search_pitch_reg;
  reg [XU-1:0] tile_search_lines_reg;

  // Outputs
  reg stash_valid_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] stash_index_reg;
  reg [ZU-1:0] stash_ref_z_reg;
  reg [XU-1:0] stash_ref_x_reg;
  reg [`ILL_KA_W-1:0] stash_ka_reg;
  reg [`ILL_KL_W-1:0] stash_kl_reg;
  reg [ZU-1:0] stash_search_z_reg;
  reg [XU-1:0] stash_search_x_reg;
  reg [`ILL_LAG_A_W-1:0] stash_a_lo_reg;
  reg [`ILL_LAG_A_W-1:0] stash_a_hi_reg;
  reg [`ILL_LAG_L_W-1:0] stash_l_lo_reg;
  reg [`ILL_LAG_L_W-1:0] stash_l_hi_reg;
  reg [`ILL_CENTRE_A_W-1:0] stash_centre_a_reg;
  reg [`ILL_CENTRE_L_W-1:0] stash_centre_l_reg;
  reg stash_empty_reg;
  reg tile_valid_reg;
  reg [COUNT_W-1:0] out_count_reg;
  reg [ZU-1:0] out_ref_start_reg;
  reg [PW-1:0] out_ref_pitch_reg;
  reg [XU-1:0] out_ref_line_reg;
  reg [XU-1:0] out_ref_lines_reg;
  reg [ZU-1:0] out_search_start_reg;
  reg [PW-1:0] out_search_pitch_reg;
  reg [XU-1:0] out_search_line_reg;
  reg [XU-1:0] out_search_lines_reg;

  wire take = (phase_reg == PHASE_TAKE) && s_kernel_valid;
  wire outputs_free = !stash_valid_reg && !tile_valid_reg;
  wire decide = (phase_reg == PHASE_DECIDE) && outputs_free;

  // A lone kernel always fits, so only a kernel joining an open tile can
  // fail the check and close it.
  wire fits = !open_reg || ((cand_ref_area_reg <= REF_AREA_MAX) && (cand_search_area_reg <= SEARCH_AREA_MAX));
  wire [COUNT_W-1:0] count_added = count_reg + 1'b1;
  wire close_after = column_last_reg || (count_added == COUNT_MAX);
  wire accept = decide && fits;
  wire reject = decide && !fits;

  // Step the phases
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      phase_reg <= PHASE_TAKE;
    end else begin
      case (phase_reg)
        PHASE_TAKE: begin
          if (s_kernel_valid) begin
            phase_reg <= PHASE_SPAN;
          end
        end
        PHASE_SPAN: begin
          phase_reg <= PHASE_AREA;
        end
        PHASE_AREA: begin
          phase_reg <= PHASE_DECIDE;
        end
        default: begin
          if (accept) begin
            phase_reg <= PHASE_TAKE;
          end else if (reject) begin
            phase_reg <= PHASE_SPAN;
          end
        end
      endcase
    end
  end

  // Take the kernel
  always @(posedge aclk) begin
    if (take) begin
      index_reg <= s_kernel_index;
      ref_z0_reg <= s_kernel_ref_z0;
      ref_z1_reg <= s_kernel_ref_z1;
      ref_x0_reg <= s_kernel_ref_x0;
      ref_x1_reg <= s_kernel_ref_x1;
      ka_reg <= s_kernel_ka;
      kl_reg <= s_kernel_kl;
      search_z0_reg <= s_kernel_search_z0;
      search_z1_reg <= s_kernel_search_z1;
      search_x0_reg <= s_kernel_search_x0;
      search_x1_reg <= s_kernel_search_x1;
      a_lo_reg <= s_kernel_a_lo;
      a_hi_reg <= s_kernel_a_hi;
      l_lo_reg <= s_kernel_l_lo;
      l_hi_reg <= s_kernel_l_hi;
      centre_a_reg <= s_kernel_centre_a;
      centre_l_reg <= s_kernel_centre_l;
      empty_reg <= s_kernel_empty;
      column_last_reg <= s_kernel_column_last;
    end
  end

  // Unite with the open tile, or start over with the kernel alone
  always @(posedge aclk) begin
    if (take && open_reg) begin
      cand_ref_z0_reg <= (s_kernel_ref_z0 < tile_ref_z0_reg) ? s_kernel_ref_z0 : tile_ref_z0_reg;
      cand_ref_z1_reg <= (s_kernel_ref_z1 > tile_ref_z1_reg) ? s_kernel_ref_z1 : tile_ref_z1_reg;
      cand_ref_x0_reg <= (s_kernel_ref_x0 < tile_ref_x0_reg) ? s_kernel_ref_x0 : tile_ref_x0_reg;
      cand_ref_x1_reg <= (s_kernel_ref_x1 > tile_ref_x1_reg) ? s_kernel_ref_x1 : tile_ref_x1_reg;
      cand_search_z0_reg <= (s_kernel_search_z0 < tile_search_z0_reg) ? s_kernel_search_z0 : tile_search_z0_reg;
      cand_search_z1_reg <= (s_kernel_search_z1 > tile_search_z1_reg) ? s_kernel_search_z1 : tile_search_z1_reg;
      cand_search_x0_reg <= (s_kernel_search_x0 < tile_search_x0_reg) ? s_kernel_search_x0 : tile_search_x0_reg;
      cand_search_x1_reg <= (s_kernel_search_x1 > tile_search_x1_reg) ? s_kernel_search_x1 : tile_search_x1_reg;
    end else if (take) begin
      cand_ref_z0_reg <= s_kernel_ref_z0;
      cand_ref_z1_reg <= s_kernel_ref_z1;
      cand_ref_x0_reg <= s_kernel_ref_x0;
      cand_ref_x1_reg <= s_kernel_ref_x1;
      cand_search_z0_reg <= s_kernel_search_z0;
      cand_search_z1_reg <= s_kernel_search_z1;
      cand_search_x0_reg <= s_kernel_search_x0;
      cand_search_x1_reg <= s_kernel_search_x1;
    end else if (reject) begin
      cand_ref_z0_reg <= ref_z0_reg;
      cand_ref_z1_reg <= ref_z1_reg;
      cand_ref_x0_reg <= ref_x0_reg;
      cand_ref_x1_reg <= ref_x1_reg;
      cand_search_z0_reg <= search_z0_reg;
      cand_search_z1_reg <= search_z1_reg;
      cand_search_x0_reg <= search_x0_reg;
      cand_search_x1_reg <= search_x1_reg;
    end
  end

  // Measure pitch and lines
  wire [PW-1:0] ref_word_first = {
    {(PW - ZU + WORD_SHIFT) {1'b0}}, cand_ref_z0_reg[ZU-1:WORD_SHIFT]
  };
  wire [PW-1:0] ref_word_last = {{(PW - ZU + WORD_SHIFT) {1'b0}}, cand_ref_z1_reg[ZU-1:WORD_SHIFT]};
  wire [PW-1:0] search_word_first = {
    {(PW - ZU + WORD_SHIFT) {1'b0}}, cand_search_z0_reg[ZU-1:WORD_SHIFT]
  };
  wire [PW-1:0] search_word_last = {
    {(PW - ZU + WORD_SHIFT) {1'b0}}, cand_search_z1_reg[ZU-1:WORD_SHIFT]
  };

  always @(posedge aclk) begin
    if (phase_reg == PHASE_SPAN) begin
      cand_ref_pitch_reg <= ref_word_last - ref_word_first + 1'b1;
      cand_ref_lines_reg <= cand_ref_x1_reg - cand_ref_x0_reg + 1'b1;
      cand_search_pitch_reg <= search_word_last - search_word_first + 1'b1;
      cand_search_lines_reg <= cand_search_x1_reg - cand_search_x0_reg + 1'b1;
    end
    if (phase_reg == PHASE_AREA) begin
      cand_ref_area_reg <= cand_ref_pitch_reg * cand_ref_lines_reg;
      cand_search_area_reg <= cand_search_pitch_reg * cand_search_lines_reg;
    end
  end

  // Grow the open tile or close it
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      open_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else if (accept) begin
      open_reg  <= !close_after;
      count_reg <= close_after ? {COUNT_W{1'b0}} : count_added;
    end else if (reject) begin
      open_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end
  end

  always @(posedge aclk) begin
    if (accept) begin
      tile_ref_z0_reg <= cand_ref_z0_reg;
      tile_ref_z1_reg <= cand_ref_z1_reg;
      tile_ref_x0_reg <= cand_ref_x0_reg;
      tile_ref_x1_reg <= cand_ref_x1_reg;
      tile_search_z0_reg <= cand_search_z0_reg;
      tile_search_z1_reg <= cand_search_z1_reg;
      tile_search_x0_reg <= cand_search_x0_reg;
      tile_search_x1_reg <= cand_search_x1_reg;
      tile_ref_pitch_reg <= cand_ref_pitch_reg;
      tile_ref_lines_reg <= cand_ref_lines_reg;
      tile_search_pitch_reg <= cand_search_pitch_reg;
      tile_search_lines_reg <= cand_search_lines_reg;
    end
  end

  // Hand over the kernel and the closed tile
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      stash_valid_reg <= 1'b0;
      tile_valid_reg  <= 1'b0;
    end else begin
      if (accept) begin
        stash_valid_reg <= 1'b1;
      end else if (m_stash_ready) begin
        stash_valid_reg <= 1'b0;
      end
      if ((accept && close_after) || reject) begin
        tile_valid_reg <= 1'b1;
      end else if (m_tile_ready) begin
        tile_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (accept) begin
      stash_index_reg <= index_reg;
      stash_ref_z_reg <= ref_z0_reg;
      stash_ref_x_reg <= ref_x0_reg;
      stash_ka_reg <= ka_reg;
      stash_kl_reg <= kl_reg;
      stash_search_z_reg <= search_z0_reg;
      stash_search_x_reg <= search_x0_reg;
      stash_a_lo_reg <= a_lo_reg;
      stash_a_hi_reg <= a_hi_reg;
      stash_l_lo_reg <= l_lo_reg;
      stash_l_hi_reg <= l_hi_reg;
      stash_centre_a_reg <= centre_a_reg;
      stash_centre_l_reg <= centre_l_reg;
      stash_empty_reg <= empty_reg;
    end
  end

  always @(posedge aclk) begin
    if (accept && close_after) begin
      out_count_reg <= count_added;
      out_ref_start_reg <= {cand_ref_z0_reg[ZU-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
      out_ref_pitch_reg <= cand_ref_pitch_reg;
      out_ref_line_reg <= cand_ref_x0_reg;
      out_ref_lines_reg <= cand_ref_lines_reg;
      out_search_start_reg <= {cand_search_z0_reg[ZU-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
      out_search_pitch_reg <= cand_search_pitch_reg;
      out_search_line_reg <= cand_search_x0_reg;
      out_search_lines_reg <= cand_search_lines_reg;
    end else if (reject) begin
      out_count_reg <= count_reg;
      out_ref_start_reg <= {tile_ref_z0_reg[ZU-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
      out_ref_pitch_reg <= tile_ref_pitch_reg;
      out_ref_line_reg <= tile_ref_x0_reg;
      out_ref_lines_reg <= tile_ref_lines_reg;
      out_search_start_reg <= {tile_search_z0_reg[ZU-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
      out_search_pitch_reg <= tile_search_pitch_reg;
      out_search_line_reg <= tile_search_x0_reg;
      out_search_lines_reg <= tile_search_lines_reg;
    end
  end

  assign s_kernel_ready = (phase_reg == PHASE_TAKE);

  assign m_stash_valid = stash_valid_reg;
  assign m_stash_index = stash_index_reg;
  assign m_stash_ref_z = stash_ref_z_reg;
  assign m_stash_ref_x = stash_ref_x_reg;
  assign m_stash_ka = stash_ka_reg;
  assign m_stash_kl = stash_kl_reg;
  assign m_stash_search_z = stash_search_z_reg;
  assign m_stash_search_x = stash_search_x_reg;
  assign m_stash_a_lo = stash_a_lo_reg;
  assign m_stash_a_hi = stash_a_hi_reg;
  assign m_stash_l_lo = stash_l_lo_reg;
  assign m_stash_l_hi = stash_l_hi_reg;
  assign m_stash_centre_a = stash_centre_a_reg;
  assign m_stash_centre_l = stash_centre_l_reg;
  assign m_stash_empty = stash_empty_reg;

  assign m_tile_valid = tile_valid_reg;
  assign m_tile_count = out_count_reg;
  assign m_tile_ref_start = out_ref_start_reg;
  assign m_tile_ref_pitch = out_ref_pitch_reg;
  assign m_tile_ref_line = out_ref_line_reg;
  assign m_tile_ref_lines = out_ref_lines_reg;
  assign m_tile_search_start = out_search_start_reg;
  assign m_tile_search_pitch = out_search_pitch_reg;
  assign m_tile_search_line = out_search_line_reg;
  assign m_tile_search_lines = out_search_lines_reg;

endmodule
