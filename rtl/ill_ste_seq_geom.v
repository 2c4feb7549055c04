// Kernel geometry pipeline

`include "ill_ste_defs.vh"

module ill_ste_seq_geom (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // Level
    input wire [`ILL_DLOG_W-1:0] level_dlog,
    input wire [`ILL_KA_W-1:0] level_ka,
    input wire [`ILL_KL_W-1:0] level_kl,
    input wire [`ILL_SA_W-1:0] level_sa,
    input wire [`ILL_SL_W-1:0] level_sl,
    input wire [`ILL_SAMPLES_W-1:0] level_last_sample,
    input wire [`ILL_LINES_W-1:0] frame_last_line,

    // Kernels with their centres
    input wire s_centre_valid,
    output wire s_centre_ready,
    input wire [`ILL_KERNEL_IDX_W-1:0] s_centre_index,
    input wire [`ILL_SAMPLES_W-1:0] s_centre_z,
    input wire [`ILL_LINES_W-1:0] s_centre_x,
    input wire [`ILL_CENTRE_A_W-1:0] s_centre_a,
    input wire [`ILL_CENTRE_L_W-1:0] s_centre_l,
    input wire s_centre_column_last,

    // Kernel geometry
    output wire m_kernel_valid,
    input wire m_kernel_ready,
    output wire [`ILL_KERNEL_IDX_W-1:0] m_kernel_index,
    output wire [`ILL_SAMPLES_W-1:0] m_kernel_ref_z0,
    output wire [`ILL_SAMPLES_W-1:0] m_kernel_ref_z1,
    output wire [`ILL_LINES_W-1:0] m_kernel_ref_x0,
    output wire [`ILL_LINES_W-1:0] m_kernel_ref_x1,
    output wire [`ILL_KA_W-1:0] m_kernel_ka,
    output wire [`ILL_KL_W-1:0] m_kernel_kl,
    output wire [`ILL_SAMPLES_W-1:0] m_kernel_search_z0,
    output wire [`ILL_SAMPLES_W-1:0] m_kernel_search_z1,
    output wire [`ILL_LINES_W-1:0] m_kernel_search_x0,
    output wire [`ILL_LINES_W-1:0] m_kernel_search_x1,
    output wire [`ILL_LAG_A_W-1:0] m_kernel_a_lo,
    output wire [`ILL_LAG_A_W-1:0] m_kernel_a_hi,
    output wire [`ILL_LAG_L_W-1:0] m_kernel_l_lo,
    output wire [`ILL_LAG_L_W-1:0] m_kernel_l_hi,
    output wire [`ILL_CENTRE_A_W-1:0] m_kernel_centre_a,
    output wire [`ILL_CENTRE_L_W-1:0] m_kernel_centre_l,
    output wire m_kernel_empty,
    output wire m_kernel_column_last
);

  // Signed working widths for samples and lines
  localparam ZW = `ILL_SAMPLES_W + 2;
  localparam XW = `ILL_LINES_W + 2;
  localparam ZU = `ILL_SAMPLES_W;
  localparam XU = `ILL_LINES_W;
  localparam STAGES = 6;
  localparam HALF_STEP_W = 3;

  reg [STAGES-1:0] valid_reg;
  wire advance = !valid_reg[STAGES-1] || m_kernel_ready;

  // Level constants
  reg [HALF_STEP_W-1:0] half_step;
  always @(*) begin
    case (level_dlog)
      2'd0: half_step = 3'd0;
      2'd1: half_step = 3'd1;
      2'd2: half_step = 3'd2;
      default: half_step = 3'd4;
    endcase
  end

  wire [`ILL_KA_W-1:0] half_ka = level_ka >> 1;
  wire [`ILL_KA_W-1:0] tail_ka = level_ka - 1'b1 - half_ka;
  wire [`ILL_KL_W-1:0] half_kl = level_kl >> 1;
  wire [`ILL_KL_W-1:0] tail_kl = level_kl - 1'b1 - half_kl;
  wire signed [ZW-1:0] last_sample = $signed({2'b00, level_last_sample});
  wire signed [XW-1:0] last_line = $signed({2'b00, frame_last_line});
  wire signed [ZW-1:0] search_a = $signed({{(ZW - `ILL_SA_W) {1'b0}}, level_sa});
  wire signed [XW-1:0] search_l = $signed({{(XW - `ILL_SL_W) {1'b0}}, level_sl});

  // Round the centre sample and clip the lines
  reg [`ILL_KERNEL_IDX_W-1:0] s1_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] s1_ca_reg;
  reg [`ILL_CENTRE_L_W-1:0] s1_cl_reg;
  reg s1_column_last_reg;
  reg [ZU:0] s1_cz_reg;
  reg [XU-1:0] s1_x0c_reg;
  reg [XU-1:0] s1_x1c_reg;

  wire [ZU:0] rounded_z = {1'b0, s_centre_z} + {{(ZU + 1 - HALF_STEP_W) {1'b0}}, half_step};
  wire signed [XW-1:0] line_x = $signed({2'b00, s_centre_x});
  wire signed [XW-1:0] x0 = line_x - $signed({{(XW - `ILL_KL_W) {1'b0}}, half_kl});
  wire signed [XW-1:0] x1 = line_x + $signed({{(XW - `ILL_KL_W) {1'b0}}, tail_kl});
  wire [XU-1:0] x0c = (x0 < 0) ? {XU{1'b0}} : x0[XU-1:0];
  wire [XU-1:0] x1c = (x1 > last_line) ? frame_last_line : x1[XU-1:0];

  always @(posedge aclk) begin
    if (advance) begin
      s1_index_reg <= s_centre_index;
      s1_ca_reg <= s_centre_a;
      s1_cl_reg <= s_centre_l;
      s1_column_last_reg <= s_centre_column_last;
      s1_cz_reg <= rounded_z >> level_dlog;
      s1_x0c_reg <= x0c;
      s1_x1c_reg <= x1c;
    end
  end

  // Place the axial footprint and bound the lateral lags
  reg [`ILL_KERNEL_IDX_W-1:0] s2_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] s2_ca_reg;
  reg [`ILL_CENTRE_L_W-1:0] s2_cl_reg;
  reg s2_column_last_reg;
  reg signed [ZW-1:0] s2_z0_reg;
  reg signed [ZW-1:0] s2_z1_reg;
  reg [XU-1:0] s2_x0c_reg;
  reg [XU-1:0] s2_x1c_reg;
  reg [`ILL_KL_W-1:0] s2_kl_reg;
  reg signed [XW-1:0] s2_l_lo_reg;
  reg signed [XW-1:0] s2_l_hi_reg;
  reg signed [XW-1:0] s2_xs0_reg;
  reg signed [XW-1:0] s2_xs1_reg;

  wire signed [ZW-1:0] centre_full = $signed({1'b0, s1_cz_reg});
  wire signed [ZW-1:0] centre_z = (centre_full > last_sample) ? last_sample : centre_full;
  wire signed [XW-1:0] centre_l = {
    {(XW - `ILL_CENTRE_L_W) {s1_cl_reg[`ILL_CENTRE_L_W-1]}}, s1_cl_reg
  };
  wire signed [XW-1:0] clip_x0 = $signed({2'b00, s1_x0c_reg});
  wire signed [XW-1:0] clip_x1 = $signed({2'b00, s1_x1c_reg});

  always @(posedge aclk) begin
    if (advance) begin
      s2_index_reg <= s1_index_reg;
      s2_ca_reg <= s1_ca_reg;
      s2_cl_reg <= s1_cl_reg;
      s2_column_last_reg <= s1_column_last_reg;
      s2_z0_reg <= centre_z - $signed({{(ZW - `ILL_KA_W) {1'b0}}, half_ka});
      s2_z1_reg <= centre_z + $signed({{(ZW - `ILL_KA_W) {1'b0}}, tail_ka});
      s2_x0c_reg <= s1_x0c_reg;
      s2_x1c_reg <= s1_x1c_reg;
      s2_kl_reg <= s1_x1c_reg[`ILL_KL_W-1:0] - s1_x0c_reg[`ILL_KL_W-1:0] + 1'b1;
      s2_l_lo_reg <= -(centre_l + clip_x0);
      s2_l_hi_reg <= last_line - clip_x1 - centre_l;
      s2_xs0_reg <= clip_x0 + centre_l;
      s2_xs1_reg <= clip_x1 + centre_l;
    end
  end

  // Clip the samples and limit the lateral lags
  reg [`ILL_KERNEL_IDX_W-1:0] s3_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] s3_ca_reg;
  reg [`ILL_CENTRE_L_W-1:0] s3_cl_reg;
  reg s3_column_last_reg;
  reg [ZU-1:0] s3_z0c_reg;
  reg [ZU-1:0] s3_z1c_reg;
  reg [XU-1:0] s3_x0c_reg;
  reg [XU-1:0] s3_x1c_reg;
  reg [`ILL_KL_W-1:0] s3_kl_reg;
  reg signed [XW-1:0] s3_l_lo_reg;
  reg signed [XW-1:0] s3_l_hi_reg;
  reg signed [XW-1:0] s3_xs0_reg;
  reg signed [XW-1:0] s3_xs1_reg;

  wire [ZU-1:0] z0c = (s2_z0_reg < 0) ? {ZU{1'b0}} : s2_z0_reg[ZU-1:0];
  wire [ZU-1:0] z1c = (s2_z1_reg > last_sample) ? level_last_sample : s2_z1_reg[ZU-1:0];

  always @(posedge aclk) begin
    if (advance) begin
      s3_index_reg <= s2_index_reg;
      s3_ca_reg <= s2_ca_reg;
      s3_cl_reg <= s2_cl_reg;
      s3_column_last_reg <= s2_column_last_reg;
      s3_z0c_reg <= z0c;
      s3_z1c_reg <= z1c;
      s3_x0c_reg <= s2_x0c_reg;
      s3_x1c_reg <= s2_x1c_reg;
      s3_kl_reg <= s2_kl_reg;
      s3_l_lo_reg <= (s2_l_lo_reg < -search_l) ? -search_l : s2_l_lo_reg;
      s3_l_hi_reg <= (s2_l_hi_reg > search_l) ? search_l : s2_l_hi_reg;
      s3_xs0_reg <= s2_xs0_reg;
      s3_xs1_reg <= s2_xs1_reg;
    end
  end

  // Measure the kernel and bound the axial lags
  reg [`ILL_KERNEL_IDX_W-1:0] s4_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] s4_ca_reg;
  reg [`ILL_CENTRE_L_W-1:0] s4_cl_reg;
  reg s4_column_last_reg;
  reg [ZU-1:0] s4_z0c_reg;
  reg [ZU-1:0] s4_z1c_reg;
  reg [XU-1:0] s4_x0c_reg;
  reg [XU-1:0] s4_x1c_reg;
  reg [`ILL_KA_W-1:0] s4_ka_reg;
  reg [`ILL_KL_W-1:0] s4_kl_reg;
  reg signed [ZW-1:0] s4_a_lo_reg;
  reg signed [ZW-1:0] s4_a_hi_reg;
  reg signed [ZW-1:0] s4_zs0_reg;
  reg signed [ZW-1:0] s4_zs1_reg;
  reg signed [XW-1:0] s4_l_lo_reg;
  reg signed [XW-1:0] s4_l_hi_reg;
  reg s4_l_empty_reg;
  reg signed [XW-1:0] s4_xs0_reg;
  reg signed [XW-1:0] s4_xs1_reg;

  wire signed [ZW-1:0] centre_a = {
    {(ZW - `ILL_CENTRE_A_W) {s3_ca_reg[`ILL_CENTRE_A_W-1]}}, s3_ca_reg
  };
  wire signed [ZW-1:0] clip_z0 = $signed({2'b00, s3_z0c_reg});
  wire signed [ZW-1:0] clip_z1 = $signed({2'b00, s3_z1c_reg});

  always @(posedge aclk) begin
    if (advance) begin
      s4_index_reg <= s3_index_reg;
      s4_ca_reg <= s3_ca_reg;
      s4_cl_reg <= s3_cl_reg;
      s4_column_last_reg <= s3_column_last_reg;
      s4_z0c_reg <= s3_z0c_reg;
      s4_z1c_reg <= s3_z1c_reg;
      s4_x0c_reg <= s3_x0c_reg;
      s4_x1c_reg <= s3_x1c_reg;
      s4_ka_reg <= s3_z1c_reg[`ILL_KA_W-1:0] - s3_z0c_reg[`ILL_KA_W-1:0] + 1'b1;
      s4_kl_reg <= s3_kl_reg;
      s4_a_lo_reg <= -(centre_a + clip_z0);
      s4_a_hi_reg <= last_sample - clip_z1 - centre_a;
      s4_zs0_reg <= clip_z0 + centre_a;
      s4_zs1_reg <= clip_z1 + centre_a;
      s4_l_lo_reg <= s3_l_lo_reg;
      s4_l_hi_reg <= s3_l_hi_reg;
      s4_l_empty_reg <= (s3_l_lo_reg > s3_l_hi_reg);
      s4_xs0_reg <= s3_xs0_reg;
      s4_xs1_reg <= s3_xs1_reg;
    end
  end

  // Limit the axial lags
  reg [`ILL_KERNEL_IDX_W-1:0] s5_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] s5_ca_reg;
  reg [`ILL_CENTRE_L_W-1:0] s5_cl_reg;
  reg s5_column_last_reg;
  reg [ZU-1:0] s5_z0c_reg;
  reg [ZU-1:0] s5_z1c_reg;
  reg [XU-1:0] s5_x0c_reg;
  reg [XU-1:0] s5_x1c_reg;
  reg [`ILL_KA_W-1:0] s5_ka_reg;
  reg [`ILL_KL_W-1:0] s5_kl_reg;
  reg signed [ZW-1:0] s5_a_lo_reg;
  reg signed [ZW-1:0] s5_a_hi_reg;
  reg signed [ZW-1:0] s5_zs0_reg;
  reg signed [ZW-1:0] s5_zs1_reg;
  reg signed [XW-1:0] s5_l_lo_reg;
  reg signed [XW-1:0] s5_l_hi_reg;
  reg s5_l_empty_reg;
  reg signed [XW-1:0] s5_xs0_reg;
  reg signed [XW-1:0] s5_xs1_reg;

  always @(posedge aclk) begin
    if (advance) begin
      s5_index_reg <= s4_index_reg;
      s5_ca_reg <= s4_ca_reg;
      s5_cl_reg <= s4_cl_reg;
      s5_column_last_reg <= s4_column_last_reg;
      s5_z0c_reg <= s4_z0c_reg;
      s5_z1c_reg <= s4_z1c_reg;
      s5_x0c_reg <= s4_x0c_reg;
      s5_x1c_reg <= s4_x1c_reg;
      s5_ka_reg <= s4_ka_reg;
      s5_kl_reg <= s4_kl_reg;
      s5_a_lo_reg <= (s4_a_lo_reg < -search_a) ? -search_a : s4_a_lo_reg;
      s5_a_hi_reg <= (s4_a_hi_reg > search_a) ? search_a : s4_a_hi_reg;
      s5_zs0_reg <= s4_zs0_reg;
      s5_zs1_reg <= s4_zs1_reg;
      s5_l_lo_reg <= s4_l_lo_reg;
      s5_l_hi_reg <= s4_l_hi_reg;
      s5_l_empty_reg <= s4_l_empty_reg;
      s5_xs0_reg <= s4_xs0_reg;
      s5_xs1_reg <= s4_xs1_reg;
    end
  end

  // Mark empty rectangles and place the search footprint
  reg [`ILL_KERNEL_IDX_W-1:0] s6_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] s6_ca_reg;
  reg [`ILL_CENTRE_L_W-1:0] s6_cl_reg;
  reg s6_column_last_reg;
  reg [ZU-1:0] s6_z0c_reg;
  reg [ZU-1:0] s6_z1c_reg;
  reg [XU-1:0] s6_x0c_reg;
  reg [XU-1:0] s6_x1c_reg;
  reg [`ILL_KA_W-1:0] s6_ka_reg;
  reg [`ILL_KL_W-1:0] s6_kl_reg;
  reg s6_empty_reg;
  reg [ZU-1:0] s6_zs0_reg;
  reg [ZU-1:0] s6_zs1_reg;
  reg [XU-1:0] s6_xs0_reg;
  reg [XU-1:0] s6_xs1_reg;
  reg [`ILL_LAG_A_W-1:0] s6_a_lo_reg;
  reg [`ILL_LAG_A_W-1:0] s6_a_hi_reg;
  reg [`ILL_LAG_L_W-1:0] s6_l_lo_reg;
  reg [`ILL_LAG_L_W-1:0] s6_l_hi_reg;

  wire empty = s5_l_empty_reg || (s5_a_lo_reg > s5_a_hi_reg);
  wire [ZW-1:0] search_z0 = s5_zs0_reg + s5_a_lo_reg;
  wire [ZW-1:0] search_z1 = s5_zs1_reg + s5_a_hi_reg;
  wire [XW-1:0] search_x0 = s5_xs0_reg + s5_l_lo_reg;
  wire [XW-1:0] search_x1 = s5_xs1_reg + s5_l_hi_reg;

  // The lags and search bounds of a non-empty rectangle fit their fields,
  // so the top bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ZW-1:0] lag_a_lo = s5_a_lo_reg;
  wire [ZW-1:0] lag_a_hi = s5_a_hi_reg;
  wire [XW-1:0] lag_l_lo = s5_l_lo_reg;
  wire [XW-1:0] lag_l_hi = s5_l_hi_reg;
  wire [ZW-1:0] search_z0_high = search_z0;
  wire [ZW-1:0] search_z1_high = search_z1;
  wire [XW-1:0] search_x0_high = search_x0;
  wire [XW-1:0] search_x1_high = search_x1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (advance) begin
      s6_index_reg <= s5_index_reg;
      s6_ca_reg <= s5_ca_reg;
      s6_cl_reg <= s5_cl_reg;
      s6_column_last_reg <= s5_column_last_reg;
      s6_z0c_reg <= s5_z0c_reg;
      s6_z1c_reg <= s5_z1c_reg;
      s6_x0c_reg <= s5_x0c_reg;
      s6_x1c_reg <= s5_x1c_reg;
      s6_ka_reg <= s5_ka_reg;
      s6_kl_reg <= s5_kl_reg;
      s6_empty_reg <= empty;
      if (empty) begin
        s6_zs0_reg  <= s5_z0c_reg;
        s6_zs1_reg  <= s5_z1c_reg;
        s6_xs0_reg  <= s5_x0c_reg;
        s6_xs1_reg  <= s5_x1c_reg;
        s6_a_lo_reg <= {`ILL_LAG_A_W{1'b0}};
        s6_a_hi_reg <= {`ILL_LAG_A_W{1'b0}};
        s6_l_lo_reg <= {`ILL_LAG_L_W{1'b0}};
        s6_l_hi_reg <= {`ILL_LAG_L_W{1'b0}};
      end else begin
        s6_zs0_reg  <= search_z0_high[ZU-1:0];
        s6_zs1_reg  <= search_z1_high[ZU-1:0];
        s6_xs0_reg  <= search_x0_high[XU-1:0];
        s6_xs1_reg  <= search_x1_high[XU-1:0];
        s6_a_lo_reg <= lag_a_lo[`ILL_LAG_A_W-1:0];
        s6_a_hi_reg <= lag_a_hi[`ILL_LAG_A_W-1:0];
        s6_l_lo_reg <= lag_l_lo[`ILL_LAG_L_W-1:0];
        s6_l_hi_reg <= lag_l_hi[`ILL_LAG_L_W-1:0];
      end
    end
  end

  // Advance the valid bits
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[STAGES-2:0], s_centre_valid};
    end
  end

  assign s_centre_ready = advance;

  assign m_kernel_valid = valid_reg[STAGES-1];
  assign m_kernel_index = s6_index_reg;
  assign m_kernel_ref_z0 = s6_z0c_reg;
  assign m_kernel_ref_z1 = s6_z1c_reg;
  assign m_kernel_ref_x0 = s6_x0c_reg;
  assign m_kernel_ref_x1 = s6_x1c_reg;
  assign m_kernel_ka = s6_ka_reg;
  assign m_kernel_kl = s6_kl_reg;
  assign m_kernel_search_z0 = s6_zs0_reg;
  assign m_kernel_search_z1 = s6_zs1_reg;
  assign m_kernel_search_x0 = s6_xs0_reg;
  assign m_kernel_search_x1 = s6_xs1_reg;
  assign m_kernel_a_lo = s6_a_lo_reg;
  assign m_kernel_a_hi = s6_a_hi_reg;
  assign m_kernel_l_lo = s6_l_lo_reg;
  assign m_kernel_l_hi = s6_l_hi_reg;
  assign m_kernel_centre_a = s6_ca_reg;
  assign m_kernel_centre_l = s6_cl_reg;
  assign m_kernel_empty = s6_empty_reg;
  assign m_kernel_column_last = s6_column_last_reg;

endmodule
