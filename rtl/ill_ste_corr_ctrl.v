// Correlation array descriptor walk

`include "ill_ste_defs.vh"

module ill_ste_corr_ctrl #(
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire stall_next,
    input wire s_kdesc_valid,
    output wire s_kdesc_ready,
    input wire [`ILL_KD_W-1:0] s_kdesc_data,
    output wire tile_rd_valid,
    output wire tile_rd_advance,
    output wire tile_rd_half,
    output wire [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr,
    output wire [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr,
    output wire beat_valid,
    output wire beat_group_first,
    output wire beat_group_last,
    output wire beat_kernel_first,
    output wire [$clog2(`ILL_WORD_SAMPLES)-1:0] beat_count,
    output wire [$clog2(`ILL_WORD_SAMPLES)-1:0] beat_search_offset,
    output wire [$clog2(`ILL_WORD_SAMPLES)-1:0] beat_ref_offset,
    output wire [`ILL_GH_W-1:0] beat_header,
    output wire [`ILL_KS_W-1:0] beat_kernel,
    output wire tile_release,
    output wire tile_release_half
);

  localparam LOG_LANES = $clog2(LANES);
  localparam OFFSET_W = $clog2(`ILL_WORD_SAMPLES);
  localparam SEARCH_SAMPLE_W = `ILL_SEARCH_ADDR_W + OFFSET_W;
  localparam REF_ADDR_W = `ILL_REF_ADDR_W;
  localparam LAG_A_W = `ILL_LAG_A_W;
  localparam LAG_L_W = `ILL_LAG_L_W;
  localparam KA_W = `ILL_KA_W;
  localparam LINE_W = `ILL_KL_W;
  localparam CHUNK_W = KA_W - 1 - OFFSET_W;
  localparam BLOCK_W = LAG_A_W - LOG_LANES;
  localparam ROW_W = LAG_L_W;
  localparam MASK_W = `ILL_ARRAY_LANES;
  localparam [OFFSET_W-1:0] FULL_COUNT = {OFFSET_W{1'b1}};
  localparam [SEARCH_SAMPLE_W-1:0] CHUNK_STEP = `ILL_WORD_SAMPLES;
  localparam [SEARCH_SAMPLE_W-1:0] SEARCH_ONE = 1;
  localparam [SEARCH_SAMPLE_W-1:0] BLOCK_STEP = SEARCH_ONE << LOG_LANES;
  localparam [LAG_A_W-1:0] LAG_ONE = 1;
  localparam [LAG_A_W-1:0] LAG_STEP = LAG_ONE << LOG_LANES;

  // Register the stall locally
  (* keep *) reg stall_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  // Descriptor fields
  wire [KA_W-1:0] desc_ka = s_kdesc_data[`ILL_KD_KA];
  wire [LINE_W-1:0] desc_kl = s_kdesc_data[`ILL_KD_KL];
  wire [LAG_A_W-1:0] desc_a_lo = s_kdesc_data[`ILL_KD_A_LO];
  wire [LAG_A_W-1:0] desc_a_hi = s_kdesc_data[`ILL_KD_A_HI];
  wire [LAG_L_W-1:0] desc_l_lo = s_kdesc_data[`ILL_KD_L_LO];
  wire [LAG_L_W-1:0] desc_l_hi = s_kdesc_data[`ILL_KD_L_HI];
  wire desc_empty = s_kdesc_data[`ILL_KD_EMPTY];
  // Pitch bits above the buffer depth wrap away in the modular address
  // verilator lint_off UNUSEDSIGNAL
  wire [`ILL_PITCH_W-1:0] desc_ref_pitch = s_kdesc_data[`ILL_KD_REF_PITCH];
  wire [`ILL_PITCH_W-1:0] desc_search_pitch = s_kdesc_data[`ILL_KD_SEARCH_PITCH];
  wire [KA_W-1:0] desc_ka_minus = desc_ka - 1'b1;
  // verilator lint_on UNUSEDSIGNAL

  // Precompute walk limits
  wire [LAG_A_W-1:0] desc_lag_span = desc_a_hi - desc_a_lo;
  wire [LAG_L_W-1:0] desc_rows = desc_l_hi - desc_l_lo;
  wire [LINE_W-1:0] desc_lines = desc_kl - 1'b1;
  wire [CHUNK_W-1:0] desc_chunks = desc_ka_minus[KA_W-2:OFFSET_W];
  wire [OFFSET_W-1:0] desc_last_count = desc_ka_minus[OFFSET_W-1:0];
  wire [BLOCK_W-1:0] desc_blocks = desc_lag_span[LAG_A_W-1:LOG_LANES];
  wire [LANES-1:0] desc_last_mask;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_last_mask
      if (lane == 0) begin : g_first
        assign desc_last_mask[lane] = !desc_empty;
      end else begin : g_compare
        wire [LOG_LANES-1:0] lane_index = lane;
        assign desc_last_mask[lane] = !desc_empty && (lane_index <= desc_lag_span[LOG_LANES-1:0]);
      end
    end
  endgenerate

  // Sideband for the groups of this kernel
  wire [`ILL_KS_W-1:0] desc_sideband;

  assign desc_sideband[`ILL_KS_INDEX] = s_kdesc_data[`ILL_KD_INDEX];
  assign desc_sideband[`ILL_KS_A_LO] = desc_a_lo;
  assign desc_sideband[`ILL_KS_A_HI] = desc_a_hi;
  assign desc_sideband[`ILL_KS_L_LO] = desc_l_lo;
  assign desc_sideband[`ILL_KS_L_HI] = desc_l_hi;
  assign desc_sideband[`ILL_KS_CENTRE_A] = s_kdesc_data[`ILL_KD_CENTRE_A];
  assign desc_sideband[`ILL_KS_CENTRE_L] = s_kdesc_data[`ILL_KD_CENTRE_L];
  assign desc_sideband[`ILL_KS_EMPTY] = desc_empty;

  // Pending descriptor
  reg pending_valid_reg;
  reg [`ILL_KS_W-1:0] pending_sideband_reg;
  reg pending_half_reg;
  reg pending_tile_last_reg;
  reg [REF_ADDR_W-1:0] pending_ref_word_reg;
  reg [OFFSET_W-1:0] pending_ref_offset_reg;
  reg [REF_ADDR_W-1:0] pending_ref_pitch_reg;
  reg [SEARCH_SAMPLE_W-1:0] pending_search_start_reg;
  reg [SEARCH_SAMPLE_W-1:0] pending_search_pitch_reg;
  reg [CHUNK_W-1:0] pending_chunks_reg;
  reg [OFFSET_W-1:0] pending_last_count_reg;
  reg [LINE_W-1:0] pending_lines_reg;
  reg [BLOCK_W-1:0] pending_blocks_reg;
  reg [ROW_W-1:0] pending_rows_reg;
  reg [LANES-1:0] pending_last_mask_reg;
  reg [LAG_A_W-1:0] pending_a_lo_reg;
  reg [LAG_L_W-1:0] pending_l_lo_reg;

  // Active kernel
  reg active_valid_reg;
  reg active_valid_next;
  reg [`ILL_KS_W-1:0] sideband_reg;
  reg half_reg;
  reg tile_last_reg;
  reg [REF_ADDR_W-1:0] ref_word_reg;
  reg [OFFSET_W-1:0] ref_offset_reg;
  reg [REF_ADDR_W-1:0] ref_pitch_reg;
  reg [SEARCH_SAMPLE_W-1:0] search_pitch_reg;
  reg [CHUNK_W-1:0] chunks_reg;
  reg [OFFSET_W-1:0] last_count_reg;
  reg [LINE_W-1:0] lines_reg;
  reg [BLOCK_W-1:0] blocks_reg;
  reg [LANES-1:0] last_mask_reg;
  reg [LAG_A_W-1:0] a_lo_reg;

  // Walk position
  reg [CHUNK_W-1:0] chunk_left_reg;
  reg [CHUNK_W-1:0] chunk_left_next;
  reg [LINE_W-1:0] line_left_reg;
  reg [LINE_W-1:0] line_left_next;
  reg [BLOCK_W-1:0] block_left_reg;
  reg [BLOCK_W-1:0] block_left_next;
  reg [ROW_W-1:0] row_left_reg;
  reg [ROW_W-1:0] row_left_next;
  reg [SEARCH_SAMPLE_W-1:0] search_row_reg;
  reg [SEARCH_SAMPLE_W-1:0] search_row_next;
  reg [SEARCH_SAMPLE_W-1:0] search_block_reg;
  reg [SEARCH_SAMPLE_W-1:0] search_block_next;
  reg [SEARCH_SAMPLE_W-1:0] search_line_reg;
  reg [SEARCH_SAMPLE_W-1:0] search_line_next;
  reg [SEARCH_SAMPLE_W-1:0] search_chunk_reg;
  reg [SEARCH_SAMPLE_W-1:0] search_chunk_next;
  reg [REF_ADDR_W-1:0] ref_line_reg;
  reg [REF_ADDR_W-1:0] ref_line_next;
  reg [REF_ADDR_W-1:0] ref_chunk_reg;
  reg [REF_ADDR_W-1:0] ref_chunk_next;
  reg [LAG_A_W-1:0] lag_a_reg;
  reg [LAG_A_W-1:0] lag_a_next;
  reg [LAG_L_W-1:0] lag_l_reg;
  reg [LAG_L_W-1:0] lag_l_next;
  reg group_start_reg;
  reg group_start_next;
  reg kernel_first_reg;
  reg kernel_first_next;
  reg tile_release_reg;
  reg tile_release_half_reg;

  wire issue = active_valid_reg && !stall_reg;
  // Keep the end of each count in a register of its own, so the step
  // decision starts from flops and not from a compare.
  reg chunk_last_reg;
  reg line_last_reg;
  reg block_last_reg;
  reg row_last_reg;

  wire chunk_last = chunk_last_reg;
  wire line_last = line_last_reg;
  wire block_last = block_last_reg;
  wire row_last = row_last_reg;
  wire group_last = chunk_last && line_last;
  wire kernel_last = group_last && block_last && row_last;
  wire load = pending_valid_reg && (!active_valid_reg || (issue && kernel_last));
  wire take = s_kdesc_valid && s_kdesc_ready;

  // Accept in the cycle the pending descriptor moves to the walk, so kernels
  // of a single beat still run back to back.
  assign s_kdesc_ready = !pending_valid_reg || load;

  // Take the next descriptor
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pending_valid_reg <= 1'b0;
    end else if (take) begin
      pending_valid_reg <= 1'b1;
    end else if (load) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      pending_sideband_reg <= {`ILL_KS_W{1'b0}};
      pending_half_reg <= 1'b0;
      pending_tile_last_reg <= 1'b0;
      pending_ref_word_reg <= {REF_ADDR_W{1'b0}};
      pending_ref_offset_reg <= {OFFSET_W{1'b0}};
      pending_ref_pitch_reg <= {REF_ADDR_W{1'b0}};
      pending_search_start_reg <= {SEARCH_SAMPLE_W{1'b0}};
      pending_search_pitch_reg <= {SEARCH_SAMPLE_W{1'b0}};
      pending_chunks_reg <= {CHUNK_W{1'b0}};
      pending_last_count_reg <= {OFFSET_W{1'b0}};
      pending_lines_reg <= {LINE_W{1'b0}};
      pending_blocks_reg <= {BLOCK_W{1'b0}};
      pending_rows_reg <= {ROW_W{1'b0}};
      pending_last_mask_reg <= {LANES{1'b0}};
      pending_a_lo_reg <= {LAG_A_W{1'b0}};
      pending_l_lo_reg <= {LAG_L_W{1'b0}};
    end else if (take) begin
      pending_sideband_reg <= desc_sideband;
      pending_half_reg <= s_kdesc_data[`ILL_KD_HALF];
      pending_tile_last_reg <= s_kdesc_data[`ILL_KD_TILE_LAST];
      pending_ref_word_reg <= s_kdesc_data[`ILL_KD_REF_WORD];
      pending_ref_offset_reg <= s_kdesc_data[`ILL_KD_REF_OFFSET];
      pending_ref_pitch_reg <= desc_ref_pitch[REF_ADDR_W-1:0];
      pending_search_start_reg <= {
        s_kdesc_data[`ILL_KD_SEARCH_WORD], s_kdesc_data[`ILL_KD_SEARCH_OFFSET]
      };
      pending_search_pitch_reg <= {desc_search_pitch[`ILL_SEARCH_ADDR_W-1:0], {OFFSET_W{1'b0}}};
      pending_chunks_reg <= desc_chunks;
      pending_last_count_reg <= desc_last_count;
      pending_lines_reg <= desc_lines;
      pending_blocks_reg <= desc_blocks;
      pending_rows_reg <= desc_rows;
      pending_last_mask_reg <= desc_last_mask;
      pending_a_lo_reg <= desc_a_lo;
      pending_l_lo_reg <= desc_l_lo;
    end
  end

  // Step through chunks, lines, axial blocks and rows
  always @(*) begin
    active_valid_next = active_valid_reg;
    chunk_left_next = chunk_left_reg;
    line_left_next = line_left_reg;
    block_left_next = block_left_reg;
    row_left_next = row_left_reg;
    search_row_next = search_row_reg;
    search_block_next = search_block_reg;
    search_line_next = search_line_reg;
    search_chunk_next = search_chunk_reg;
    ref_line_next = ref_line_reg;
    ref_chunk_next = ref_chunk_reg;
    lag_a_next = lag_a_reg;
    lag_l_next = lag_l_reg;
    group_start_next = group_start_reg;
    kernel_first_next = kernel_first_reg;
    if (load) begin
      active_valid_next = 1'b1;
      chunk_left_next = pending_chunks_reg;
      line_left_next = pending_lines_reg;
      block_left_next = pending_blocks_reg;
      row_left_next = pending_rows_reg;
      search_row_next = pending_search_start_reg;
      search_block_next = pending_search_start_reg;
      search_line_next = pending_search_start_reg;
      search_chunk_next = pending_search_start_reg;
      ref_line_next = pending_ref_word_reg;
      ref_chunk_next = pending_ref_word_reg;
      lag_a_next = pending_a_lo_reg;
      lag_l_next = pending_l_lo_reg;
      group_start_next = 1'b1;
      kernel_first_next = 1'b1;
    end else if (issue) begin
      group_start_next = group_last;
      if (!chunk_last) begin
        chunk_left_next = chunk_left_reg - 1'b1;
        search_chunk_next = search_chunk_reg + CHUNK_STEP;
        ref_chunk_next = ref_chunk_reg + 1'b1;
      end else if (!line_last) begin
        chunk_left_next = chunks_reg;
        line_left_next = line_left_reg - 1'b1;
        search_line_next = search_line_reg + search_pitch_reg;
        search_chunk_next = search_line_reg + search_pitch_reg;
        ref_line_next = ref_line_reg + ref_pitch_reg;
        ref_chunk_next = ref_line_reg + ref_pitch_reg;
      end else if (!block_last) begin
        chunk_left_next = chunks_reg;
        line_left_next = lines_reg;
        block_left_next = block_left_reg - 1'b1;
        search_block_next = search_block_reg + BLOCK_STEP;
        search_line_next = search_block_reg + BLOCK_STEP;
        search_chunk_next = search_block_reg + BLOCK_STEP;
        ref_line_next = ref_word_reg;
        ref_chunk_next = ref_word_reg;
        lag_a_next = lag_a_reg + LAG_STEP;
        kernel_first_next = 1'b0;
      end else if (!row_last) begin
        chunk_left_next = chunks_reg;
        line_left_next = lines_reg;
        block_left_next = blocks_reg;
        row_left_next = row_left_reg - 1'b1;
        search_row_next = search_row_reg + search_pitch_reg;
        search_block_next = search_row_reg + search_pitch_reg;
        search_line_next = search_row_reg + search_pitch_reg;
        search_chunk_next = search_row_reg + search_pitch_reg;
        ref_line_next = ref_word_reg;
        ref_chunk_next = ref_word_reg;
        lag_a_next = a_lo_reg;
        lag_l_next = lag_l_reg + 1'b1;
        kernel_first_next = 1'b0;
      end else begin
        active_valid_next = 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      active_valid_reg <= 1'b0;
    end else begin
      active_valid_reg <= active_valid_next;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      chunk_left_reg <= {CHUNK_W{1'b0}};
      line_left_reg <= {LINE_W{1'b0}};
      block_left_reg <= {BLOCK_W{1'b0}};
      row_left_reg <= {ROW_W{1'b0}};
      search_row_reg <= {SEARCH_SAMPLE_W{1'b0}};
      search_block_reg <= {SEARCH_SAMPLE_W{1'b0}};
      search_line_reg <= {SEARCH_SAMPLE_W{1'b0}};
      search_chunk_reg <= {SEARCH_SAMPLE_W{1'b0}};
      ref_line_reg <= {REF_ADDR_W{1'b0}};
      ref_chunk_reg <= {REF_ADDR_W{1'b0}};
      lag_a_reg <= {LAG_A_W{1'b0}};
      lag_l_reg <= {LAG_L_W{1'b0}};
      group_start_reg <= 1'b0;
      kernel_first_reg <= 1'b0;
      chunk_last_reg <= 1'b1;
      line_last_reg <= 1'b1;
      block_last_reg <= 1'b1;
      row_last_reg <= 1'b1;
    end else begin
      chunk_last_reg <= (chunk_left_next == {CHUNK_W{1'b0}});
      line_last_reg <= (line_left_next == {LINE_W{1'b0}});
      block_last_reg <= (block_left_next == {BLOCK_W{1'b0}});
      row_last_reg <= (row_left_next == {ROW_W{1'b0}});
      chunk_left_reg <= chunk_left_next;
      line_left_reg <= line_left_next;
      block_left_reg <= block_left_next;
      row_left_reg <= row_left_next;
      search_row_reg <= search_row_next;
      search_block_reg <= search_block_next;
      search_line_reg <= search_line_next;
      search_chunk_reg <= search_chunk_next;
      ref_line_reg <= ref_line_next;
      ref_chunk_reg <= ref_chunk_next;
      lag_a_reg <= lag_a_next;
      lag_l_reg <= lag_l_next;
      group_start_reg <= group_start_next;
      kernel_first_reg <= kernel_first_next;
    end
  end

  // Hold the active kernel constants
  always @(posedge aclk) begin
    if (!aresetn) begin
      sideband_reg <= {`ILL_KS_W{1'b0}};
      half_reg <= 1'b0;
      tile_last_reg <= 1'b0;
      ref_word_reg <= {REF_ADDR_W{1'b0}};
      ref_offset_reg <= {OFFSET_W{1'b0}};
      ref_pitch_reg <= {REF_ADDR_W{1'b0}};
      search_pitch_reg <= {SEARCH_SAMPLE_W{1'b0}};
      chunks_reg <= {CHUNK_W{1'b0}};
      last_count_reg <= {OFFSET_W{1'b0}};
      lines_reg <= {LINE_W{1'b0}};
      blocks_reg <= {BLOCK_W{1'b0}};
      last_mask_reg <= {LANES{1'b0}};
      a_lo_reg <= {LAG_A_W{1'b0}};
    end else if (load) begin
      sideband_reg <= pending_sideband_reg;
      half_reg <= pending_half_reg;
      tile_last_reg <= pending_tile_last_reg;
      ref_word_reg <= pending_ref_word_reg;
      ref_offset_reg <= pending_ref_offset_reg;
      ref_pitch_reg <= pending_ref_pitch_reg;
      search_pitch_reg <= pending_search_pitch_reg;
      chunks_reg <= pending_chunks_reg;
      last_count_reg <= pending_last_count_reg;
      lines_reg <= pending_lines_reg;
      blocks_reg <= pending_blocks_reg;
      last_mask_reg <= pending_last_mask_reg;
      a_lo_reg <= pending_a_lo_reg;
    end
  end

  // Release the half once the last read of a tile has returned. The words of a read wait in the
  // macro outputs until the next advancing edge, and the next fill must not write under them.
  reg release_pending_reg;
  reg release_pending_half_reg;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      release_pending_reg <= 1'b0;
      release_pending_half_reg <= 1'b0;
      tile_release_reg <= 1'b0;
      tile_release_half_reg <= 1'b0;
    end else if (!stall_reg) begin
      release_pending_reg <= issue && kernel_last && tile_last_reg;
      release_pending_half_reg <= half_reg;
      tile_release_reg <= release_pending_reg;
      tile_release_half_reg <= release_pending_half_reg;
    end else begin
      tile_release_reg <= 1'b0;
    end
  end

  // Group header
  wire [MASK_W-1:0] group_mask;

  generate
    if (LANES < MASK_W) begin : g_narrow
      assign group_mask[MASK_W-1:LANES] = {(MASK_W - LANES) {1'b0}};
    end
  endgenerate

  assign group_mask[LANES-1:0] = block_last ? last_mask_reg : {LANES{1'b1}};

  assign beat_header[`ILL_GH_LAG_A] = lag_a_reg;
  assign beat_header[`ILL_GH_LAG_L] = lag_l_reg;
  assign beat_header[`ILL_GH_MASK] = group_mask;
  assign beat_header[`ILL_GH_FIRST] = kernel_first_reg;
  assign beat_header[`ILL_GH_LAST] = block_last && row_last;
  assign beat_header[`ILL_GH_ROW_LAST] = block_last;

  // Beat to the read pipeline
  assign beat_valid = active_valid_reg;
  assign beat_group_first = group_start_reg;
  assign beat_group_last = group_last;
  assign beat_kernel_first = kernel_first_reg;
  assign beat_count = chunk_last ? last_count_reg : FULL_COUNT;
  assign beat_search_offset = search_chunk_reg[OFFSET_W-1:0];
  assign beat_ref_offset = ref_offset_reg;
  assign beat_kernel = sideband_reg;

  assign tile_rd_valid = active_valid_reg;
  assign tile_rd_advance = !stall_reg;
  assign tile_rd_half = half_reg;
  assign tile_rd_search_addr = search_chunk_reg[SEARCH_SAMPLE_W-1:OFFSET_W];
  assign tile_rd_ref_addr = ref_chunk_reg;
  assign tile_release = tile_release_reg;
  assign tile_release_half = tile_release_half_reg;

endmodule
