// Correlation array

`include "ill_ste_defs.vh"

module ill_ste_corr #(
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire s_kdesc_valid,
    output wire s_kdesc_ready,
    input wire [`ILL_KD_W-1:0] s_kdesc_data,
    output wire tile_rd_valid,
    output wire tile_rd_advance,
    output wire tile_rd_half,
    output wire [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr,
    output wire [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr,
    input wire [`ILL_SEARCH_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_search_data,
    input wire [`ILL_REF_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_ref_data,
    output wire m_group_valid,
    input wire m_group_ready,
    output wire [`ILL_GH_W-1:0] m_group_header,
    output wire [`ILL_KS_W-1:0] m_group_kernel,
    output wire [LANES*`ILL_ACC_W-1:0] m_group_corr,
    output wire [LANES*`ILL_ACC_W-1:0] m_group_energy,
    output wire [`ILL_ACC_W-1:0] m_group_kernel_energy,
    output wire tile_release,
    output wire tile_release_half,
    output wire array_busy
);

  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam TAPS = `ILL_WORD_SAMPLES;
  localparam OFFSET_W = $clog2(TAPS);
  localparam WINDOW = LANES + TAPS - 1;
  localparam ACC_W = `ILL_ACC_W;

  // Beat fields carried down the pipeline
  localparam BEAT_GROUP_FIRST = 0;
  localparam BEAT_GROUP_LAST = 1;
  localparam BEAT_KERNEL_FIRST = 2;
  localparam BEAT_COUNT_LSB = 3;
  localparam BEAT_SEARCH_OFFSET_LSB = BEAT_COUNT_LSB + OFFSET_W;
  localparam BEAT_REF_OFFSET_LSB = BEAT_SEARCH_OFFSET_LSB + OFFSET_W;
  localparam BEAT_HEADER_LSB = BEAT_REF_OFFSET_LSB + OFFSET_W;
  localparam BEAT_KERNEL_LSB = BEAT_HEADER_LSB + `ILL_GH_W;
  localparam BEAT_W = BEAT_KERNEL_LSB + `ILL_KS_W;

  // Pipeline stages after the read request
  localparam STAGE_READ = 1;
  localparam STAGE_ALIGN = 2;
  localparam STAGE_MULTIPLY = 3;
  localparam STAGE_ENERGY = 6;
  localparam STAGE_ACCUMULATE = 7;
  localparam STAGES = 7;

  wire stall_next;

  // Every submodule registers its own copy of the stall from stall_next, so
  // each enable tree starts inside its module. The copies are kept apart so
  // synthesis does not merge them back into one.
  (* keep *)
  reg  stall_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  // Descriptor walk and tile reads
  wire beat_valid;
  wire beat_group_first;
  wire beat_group_last;
  wire beat_kernel_first;
  wire [OFFSET_W-1:0] beat_count;
  wire [OFFSET_W-1:0] beat_search_offset;
  wire [OFFSET_W-1:0] beat_ref_offset;
  wire [`ILL_GH_W-1:0] beat_header;
  wire [`ILL_KS_W-1:0] beat_kernel;

  ill_ste_corr_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .stall_next(stall_next),
      .s_kdesc_valid(s_kdesc_valid),
      .s_kdesc_ready(s_kdesc_ready),
      .s_kdesc_data(s_kdesc_data),
      .tile_rd_valid(tile_rd_valid),
      .tile_rd_advance(tile_rd_advance),
      .tile_rd_half(tile_rd_half),
      .tile_rd_search_addr(tile_rd_search_addr),
      .tile_rd_ref_addr(tile_rd_ref_addr),
      .beat_valid(beat_valid),
      .beat_group_first(beat_group_first),
      .beat_group_last(beat_group_last),
      .beat_kernel_first(beat_kernel_first),
      .beat_count(beat_count),
      .beat_search_offset(beat_search_offset),
      .beat_ref_offset(beat_ref_offset),
      .beat_header(beat_header),
      .beat_kernel(beat_kernel),
      .tile_release(tile_release),
      .tile_release_half(tile_release_half)
  );

  // Carry each beat beside its data
  wire [BEAT_W-1:0] beat_issue = {
    beat_kernel,
    beat_header,
    beat_ref_offset,
    beat_search_offset,
    beat_count,
    beat_kernel_first,
    beat_group_last,
    beat_group_first
  };

  reg [STAGES:1] stage_valid_reg;
  reg [BEAT_W-1:0] stage_beat_reg[1:STAGES];
  integer stage;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else if (!stall_reg) begin
      stage_valid_reg <= {stage_valid_reg[STAGES-1:1], beat_valid};
    end
  end

  always @(posedge aclk) begin
    if (!stall_reg) begin
      stage_beat_reg[STAGE_READ] <= beat_issue;
      for (stage = STAGE_READ + 1; stage <= STAGES; stage = stage + 1) begin
        stage_beat_reg[stage] <= stage_beat_reg[stage-1];
      end
    end
  end

  // Pick the fields each stage uses
  wire [OFFSET_W-1:0] align_search_offset = stage_beat_reg[STAGE_ALIGN][BEAT_SEARCH_OFFSET_LSB+:OFFSET_W];
  wire [OFFSET_W-1:0] align_ref_offset = stage_beat_reg[STAGE_ALIGN][BEAT_REF_OFFSET_LSB+:OFFSET_W];
  wire [OFFSET_W-1:0] align_count = stage_beat_reg[STAGE_ALIGN][BEAT_COUNT_LSB+:OFFSET_W];
  wire [OFFSET_W-1:0] energy_count_early = stage_beat_reg[STAGE_ENERGY-1][BEAT_COUNT_LSB+:OFFSET_W];
  wire energy_group_last = stage_beat_reg[STAGE_ENERGY][BEAT_GROUP_LAST];
  wire accumulate = stage_valid_reg[STAGE_ACCUMULATE];
  wire group_first = stage_beat_reg[STAGE_ACCUMULATE][BEAT_GROUP_FIRST];
  wire group_last = stage_beat_reg[STAGE_ACCUMULATE][BEAT_GROUP_LAST];
  wire kernel_first = stage_beat_reg[STAGE_ACCUMULATE][BEAT_KERNEL_FIRST];
  wire [`ILL_GH_W-1:0] group_header = stage_beat_reg[STAGE_ACCUMULATE][BEAT_HEADER_LSB+:`ILL_GH_W];
  wire [`ILL_KS_W-1:0] group_kernel = stage_beat_reg[STAGE_ACCUMULATE][BEAT_KERNEL_LSB+:`ILL_KS_W];
  wire group_end = accumulate && group_last;
  wire group_end_coming = stage_valid_reg[STAGE_ENERGY] && energy_group_last;

  assign array_busy = !stall_reg && stage_valid_reg[STAGE_MULTIPLY];

  // Align the kernel vector and window
  localparam GROUP_LANES = 2;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam GROUP_SAMPLES = GROUP_LANES + TAPS - 1;

  wire [WINDOW*SAMPLE_W-1:0] window;
  wire [`ILL_WORD_W-1:0] kernel_vector;
  wire [GROUPS*GROUP_SAMPLES*SAMPLE_W-1:0] lane_window;
  wire [GROUPS*`ILL_WORD_W-1:0] lane_kernel;

  ill_ste_corr_align #(
      .LANES(LANES),
      .GROUP_LANES(GROUP_LANES)
  ) u_align (
      .aclk(aclk),
      .aresetn(aresetn),
      .stall_next(stall_next),
      .search_data(tile_rd_search_data),
      .ref_data(tile_rd_ref_data),
      .search_offset(align_search_offset),
      .ref_offset(align_ref_offset),
      .count(align_count),
      .window(window),
      .kernel_vector(kernel_vector),
      .lane_window(lane_window),
      .lane_kernel(lane_kernel)
  );

  // Multiplier lanes
  wire [LANES*ACC_W-1:0] group_corr;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam GROUP = lane / GROUP_LANES;
      localparam GROUP_BASE = GROUP * GROUP_SAMPLES * SAMPLE_W;
      localparam OFFSET = lane - GROUP * GROUP_LANES;

      ill_ste_corr_lane u_lane (
          .aclk(aclk),
          .aresetn(aresetn),
          .stall_next(stall_next),
          .kernel_vector(lane_kernel[GROUP*`ILL_WORD_W+:`ILL_WORD_W]),
          .window(lane_window[GROUP_BASE+OFFSET*SAMPLE_W+:TAPS*SAMPLE_W]),
          .accumulate(accumulate),
          .group_first(group_first),
          .corr(group_corr[lane*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // Energy lanes and kernel energy
  wire [LANES*ACC_W-1:0] group_energy;
  wire [ACC_W-1:0] group_kernel_energy;

  ill_ste_corr_energy #(
      .LANES(LANES)
  ) u_energy (
      .aclk(aclk),
      .aresetn(aresetn),
      .stall_next(stall_next),
      .window(window),
      .kernel_vector(kernel_vector),
      .count_early(energy_count_early),
      .accumulate(accumulate),
      .group_first(group_first),
      .kernel_first(kernel_first),
      .energy(group_energy),
      .kernel_energy(group_kernel_energy)
  );

  // Output buffer and the array stall
  ill_ste_corr_outbuf #(
      .LANES(LANES)
  ) u_outbuf (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .group_end(group_end),
      .group_end_coming(group_end_coming),
      .group_corr(group_corr),
      .group_energy(group_energy),
      .group_kernel_energy(group_kernel_energy),
      .group_header(group_header),
      .group_kernel(group_kernel),
      .m_group_valid(m_group_valid),
      .m_group_ready(m_group_ready),
      .m_group_header(m_group_header),
      .m_group_kernel(m_group_kernel),
      .m_group_corr(m_group_corr),
      .m_group_energy(m_group_energy),
      .m_group_kernel_energy(m_group_kernel_energy),
      .stall_next(stall_next)
  );

endmodule
