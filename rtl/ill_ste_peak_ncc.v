// Peak NCC and result assembly

`include "ill_ste_defs.vh"

module ill_ste_peak_ncc #(
    parameter OUT_DEPTH = 4
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_record_valid,
    output wire s_record_ready,
    input wire [`ILL_KERNEL_IDX_W-1:0] s_record_index,
    input wire [`ILL_CENTRE_A_W-1:0] s_record_centre_a,
    input wire [`ILL_CENTRE_L_W-1:0] s_record_centre_l,
    input wire [`ILL_ACC_W-1:0] s_record_kernel_energy,
    input wire s_record_has_peak,
    input wire [`ILL_LAG_A_W-1:0] s_record_lag_a,
    input wire [`ILL_LAG_L_W-1:0] s_record_lag_l,
    input wire [5*`ILL_ACC_W-1:0] s_record_corr,
    input wire [5*`ILL_ACC_W-1:0] s_record_energy,
    input wire s_record_fit_ax,
    input wire s_record_fit_lat,
    input wire s_record_zero,
    input wire s_record_edge,
    output wire m_peak_valid,
    input wire m_peak_ready,
    output wire [`ILL_PK_W-1:0] m_peak_data,
    output wire overflow
);

  localparam ACC_W = `ILL_ACC_W;
  localparam NCC_W = `ILL_NCC_W;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [COUNT_W-1:0] CREDITS = OUT_DEPTH;

  // Operations per kernel, in record order
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_PEAK = 3'd0;
  localparam [OP_W-1:0] OP_AX_MINUS = 3'd1;
  localparam [OP_W-1:0] OP_AX_PLUS = 3'd2;
  localparam [OP_W-1:0] OP_LAT_MINUS = 3'd3;
  localparam [OP_W-1:0] OP_LAT_PLUS = 3'd4;

  // Fields kept while the kernel is in the pipeline
  localparam INDEX_W = `ILL_KERNEL_IDX_W;
  localparam CENTRE_A_W = `ILL_CENTRE_A_W;
  localparam CENTRE_L_W = `ILL_CENTRE_L_W;
  localparam FLAGS_W = 5;
  localparam META_LAG_L = FLAGS_W;
  localparam META_LAG_A = META_LAG_L + `ILL_LAG_L_W;
  localparam META_CENTRE_L = META_LAG_A + `ILL_LAG_A_W;
  localparam META_CENTRE_A = META_CENTRE_L + CENTRE_L_W;
  localparam META_INDEX = META_CENTRE_A + CENTRE_A_W;
  localparam META_W = META_INDEX + INDEX_W;

  // Pad the operands to every operation number
  localparam OP_SLOTS = 1 << OP_W;
  localparam OPERANDS = 5;
  wire [OP_SLOTS*ACC_W-1:0] corr_slots = {{((OP_SLOTS - OPERANDS) * ACC_W) {1'b0}}, s_record_corr};
  wire [OP_SLOTS*ACC_W-1:0] energy_slots = {
    {((OP_SLOTS - OPERANDS) * ACC_W) {1'b0}}, s_record_energy
  };

  reg [OP_W-1:0] op_reg;
  reg [COUNT_W-1:0] outstanding_reg;
  reg [NCC_W-1:0] peak_ncc_reg;
  reg [NCC_W-1:0] ax_minus_ncc_reg;
  reg [NCC_W-1:0] ax_plus_ncc_reg;
  reg [NCC_W-1:0] lat_minus_ncc_reg;

  wire rsqrt_valid;
  wire [NCC_W-1:0] rsqrt_ncc;
  wire [OP_W-1:0] rsqrt_tag;
  wire meta_valid;
  wire meta_ready;
  wire [META_W-1:0] meta_data;
  wire [COUNT_W-1:0] meta_count;
  wire out_ready;
  wire [COUNT_W-1:0] out_count;

  // Issue one operation per cycle, starting a kernel only with a free output slot
  wire start_ok = (outstanding_reg != CREDITS);
  wire issue = s_record_valid && ((op_reg != OP_PEAK) || start_ok);
  wire issue_last = issue && (op_reg == OP_LAT_PLUS);
  wire out_pop = m_peak_valid && m_peak_ready;
  wire collect_last = rsqrt_valid && (rsqrt_tag == OP_LAT_PLUS);

  always @(posedge clk) begin
    if (!aresetn || flush) begin
      op_reg <= OP_PEAK;
      outstanding_reg <= {COUNT_W{1'b0}};
    end else begin
      if (issue) begin
        op_reg <= issue_last ? OP_PEAK : (op_reg + 1'b1);
      end
      if (issue && (op_reg == OP_PEAK) && !out_pop) begin
        outstanding_reg <= outstanding_reg + 1'b1;
      end else if (!(issue && (op_reg == OP_PEAK)) && out_pop) begin
        outstanding_reg <= outstanding_reg - 1'b1;
      end
    end
  end

  ill_ste_rsqrt #(
      .TAG_W(OP_W)
  ) u_rsqrt (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(issue),
      .s_corr(corr_slots[op_reg*ACC_W+:ACC_W]),
      .s_kernel_energy(s_record_kernel_energy),
      .s_energy(energy_slots[op_reg*ACC_W+:ACC_W]),
      .s_tag(op_reg),
      .m_valid(rsqrt_valid),
      .m_ncc(rsqrt_ncc),
      .m_tag(rsqrt_tag)
  );

  // Hold the kernel fields until its last result
  ill_fifo #(
      .WIDTH(META_W),
      .DEPTH(OUT_DEPTH)
  ) u_meta_fifo (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(issue_last),
      .s_ready(meta_ready),
      .s_data({
        s_record_index,
        s_record_centre_a,
        s_record_centre_l,
        s_record_lag_a,
        s_record_lag_l,
        s_record_has_peak,
        s_record_fit_ax,
        s_record_fit_lat,
        s_record_zero,
        s_record_edge
      }),
      .m_valid(meta_valid),
      .m_ready(collect_last),
      .m_data(meta_data),
      .count(meta_count)
  );

  // Collect the results
  always @(posedge clk) begin
    if (rsqrt_valid) begin
      case (rsqrt_tag)
        OP_PEAK: peak_ncc_reg <= rsqrt_ncc;
        OP_AX_MINUS: ax_minus_ncc_reg <= rsqrt_ncc;
        OP_AX_PLUS: ax_plus_ncc_reg <= rsqrt_ncc;
        OP_LAT_MINUS: lat_minus_ncc_reg <= rsqrt_ncc;
        default: ;
      endcase
    end
  end

  wire [INDEX_W-1:0] meta_index = meta_data[META_INDEX+:INDEX_W];
  wire [CENTRE_A_W-1:0] meta_centre_a = meta_data[META_CENTRE_A+:CENTRE_A_W];
  wire [CENTRE_L_W-1:0] meta_centre_l = meta_data[META_CENTRE_L+:CENTRE_L_W];
  wire [`ILL_LAG_A_W-1:0] meta_lag_a = meta_data[META_LAG_A+:`ILL_LAG_A_W];
  wire [`ILL_LAG_L_W-1:0] meta_lag_l = meta_data[META_LAG_L+:`ILL_LAG_L_W];
  wire meta_has_peak = meta_data[4];
  wire meta_fit_ax = meta_data[3];
  wire meta_fit_lat = meta_data[2];
  wire meta_zero = meta_data[1];
  wire meta_edge = meta_data[0];

  // Assemble the peak result, with 0 for every NCC that is not used
  reg [`ILL_PK_W-1:0] peak_data;

  always @(*) begin
    peak_data = {`ILL_PK_W{1'b0}};
    peak_data[`ILL_PK_INDEX] = meta_index;
    peak_data[`ILL_PK_CENTRE_A] = meta_centre_a;
    peak_data[`ILL_PK_CENTRE_L] = meta_centre_l;
    peak_data[`ILL_PK_LAG_A] = meta_lag_a;
    peak_data[`ILL_PK_LAG_L] = meta_lag_l;
    peak_data[`ILL_PK_NCC] = meta_has_peak ? peak_ncc_reg : {NCC_W{1'b0}};
    peak_data[`ILL_PK_AX_MINUS] = meta_fit_ax ? ax_minus_ncc_reg : {NCC_W{1'b0}};
    peak_data[`ILL_PK_AX_PLUS] = meta_fit_ax ? ax_plus_ncc_reg : {NCC_W{1'b0}};
    peak_data[`ILL_PK_LAT_MINUS] = meta_fit_lat ? lat_minus_ncc_reg : {NCC_W{1'b0}};
    peak_data[`ILL_PK_LAT_PLUS] = meta_fit_lat ? rsqrt_ncc : {NCC_W{1'b0}};
    peak_data[`ILL_PK_FIT_AX] = meta_fit_ax;
    peak_data[`ILL_PK_FIT_LAT] = meta_fit_lat;
    peak_data[`ILL_PK_ZERO] = meta_zero;
    peak_data[`ILL_PK_EDGE] = meta_edge;
  end

  ill_fifo #(
      .WIDTH(`ILL_PK_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(collect_last),
      .s_ready(out_ready),
      .s_data(peak_data),
      .m_valid(m_peak_valid),
      .m_ready(m_peak_ready),
      .m_data(m_peak_data),
      .count(out_count)
  );

  assign s_record_ready = issue_last;
  assign overflow = (issue_last && !meta_ready) || (collect_last && !(meta_valid && out_ready));

  // Occupancy is tracked by the credit count instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_counts = ^{meta_count, out_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
