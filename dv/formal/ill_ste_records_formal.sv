// Record path proof harness

`include "ill_ste_defs.vh"

module ill_ste_records_formal #(
    parameter bit USE_STRAIN = 1'b1,
    parameter bit USE_WRITER = 1'b1,
    parameter int NZ_MAX = 3,
    parameter int RECORDS_MAX = 6
) (
    input logic aclk,
    input logic aresetn,
    input logic [`ILL_SC_W-1:0] strain_cfg,
    input logic s_result_valid,
    input logic [`ILL_KR_W-1:0] s_result_data,
    input logic free_record_valid,
    input logic [`ILL_REC_W-1:0] free_record_data,
    input logic free_record_ready,
    input logic [`ILL_WRD_W-1:0] wr_desc_data,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic pick
);

  localparam int INDEX_W = 5;
  localparam int LANES = 2;
  localparam int HALF_BIT = $clog2(`ILL_AXI_STRB_W) - 1;
  localparam int ADDR_LOW_W = `ILL_AXI_BOUNDARY_BITS + 1;

  logic record_valid;
  logic record_ready;
  logic [`ILL_REC_W-1:0] record_data;
  logic s_result_ready;

  // Strain estimator and record former, or free records in their place
  generate
    if (USE_STRAIN) begin : g_strain
      ill_ste_strain u_strain (
          .aclk(aclk),
          .aresetn(aresetn),
          .job_flush(1'b0),
          .strain_cfg(strain_cfg),
          .s_result_valid(s_result_valid),
          .s_result_ready(s_result_ready),
          .s_result_data(s_result_data),
          .m_record_valid(record_valid),
          .m_record_ready(record_ready),
          .m_record_data(record_data)
      );
    end else begin : g_free_records
      assign s_result_ready = 1'b0;
      assign record_valid = free_record_valid;
      assign record_data = free_record_data;
    end
  endgenerate

  // Record writer with an always willing slave, or a free sink in its place
  logic wr_desc_valid;
  logic s_wr_desc_ready;
  logic [`ILL_AXI_ID_W-1:0] m_axi_awid;
  logic [`ILL_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [`ILL_AXI_DATA_W-1:0] m_axi_wdata;
  logic [`ILL_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic wr_done;
  logic [`ILL_ADDR_W-1:0] response_addr;
  logic write_quiet;

  generate
    if (USE_WRITER) begin : g_writer
      ill_ste_dma_wr u_wr (
          .aclk(aclk),
          .aresetn(aresetn),
          .job_flush(1'b0),
          .error_stop(1'b0),
          .error_held(1'b0),
          .s_wr_desc_valid(wr_desc_valid),
          .s_wr_desc_ready(s_wr_desc_ready),
          .s_wr_desc_data(wr_desc_data),
          .s_record_valid(record_valid),
          .s_record_ready(record_ready),
          .s_record_data(record_data),
          .m_axi_awid(m_axi_awid),
          .m_axi_awaddr(m_axi_awaddr),
          .m_axi_awlen(m_axi_awlen),
          .m_axi_awsize(m_axi_awsize),
          .m_axi_awburst(m_axi_awburst),
          .m_axi_awcache(m_axi_awcache),
          .m_axi_awprot(m_axi_awprot),
          .m_axi_awvalid(m_axi_awvalid),
          .m_axi_awready(m_axi_awready),
          .m_axi_wdata(m_axi_wdata),
          .m_axi_wstrb(m_axi_wstrb),
          .m_axi_wlast(m_axi_wlast),
          .m_axi_wvalid(m_axi_wvalid),
          .m_axi_wready(m_axi_wready),
          .m_axi_bresp(`ILL_AXI_RESP_OKAY),
          .m_axi_bvalid(m_axi_bvalid),
          .m_axi_bready(m_axi_bready),
          .wr_done(wr_done),
          .response_addr(response_addr),
          .write_quiet(write_quiet)
      );
    end else begin : g_free_sink
      assign record_ready = free_record_ready;
      assign s_wr_desc_ready = 1'b1;
      assign m_axi_wvalid = 1'b0;
      assign m_axi_wdata = '0;
      assign m_axi_wstrb = '0;
      assign m_axi_wlast = 1'b0;
      assign m_axi_bready = 1'b0;
      assign wr_done = 1'b0;
    end
  endgenerate

  logic result_push;
  logic record_take;
  logic w_take;
  logic b_take;

  assign result_push = s_result_valid && s_result_ready;
  assign record_take = record_valid && record_ready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge aclk) started <= 1'b1;

  // Present the job's one descriptor until it is taken
  logic desc_taken;
  logic [3:0] bursts_sent;

  assign wr_desc_valid = !desc_taken;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      desc_taken <= 1'b0;
      bursts_sent <= '0;
    end else begin
      if (wr_desc_valid && s_wr_desc_ready) begin
        desc_taken <= 1'b1;
      end
      bursts_sent <= bursts_sent + 4'(w_take && m_axi_wlast) - 4'(b_take);
    end
  end

  // Number the results in and the records out at the strain output and on the W channel
  logic [INDEX_W-1:0] results_in;
  logic [INDEX_W-1:0] records_formed;
  logic [INDEX_W-1:0] records_written;
  logic [INDEX_W-1:0] lane_index[LANES];
  logic lane_valid[LANES];
  logic lane_edge[LANES];
  logic upper_first;
  logic watch_valid;
  logic [INDEX_W-1:0] watch_index;

  assign upper_first = wr_desc_data[HALF_BIT];
  assign lane_valid[0] = m_axi_wstrb[0];
  assign lane_valid[1] = m_axi_wstrb[`ILL_AXI_STRB_W-1];
  assign lane_edge[0] = m_axi_wdata[`ILL_REC_FLAG_EDGE];
  assign lane_edge[1] = m_axi_wdata[`ILL_REC_W+`ILL_REC_FLAG_EDGE];
  assign lane_index[0] = records_written;
  assign lane_index[1] = records_written + INDEX_W'(lane_valid[0]);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      results_in <= '0;
      records_formed <= '0;
      records_written <= '0;
      watch_valid <= 1'b0;
    end else begin
      results_in <= results_in + INDEX_W'(result_push);
      records_formed <= records_formed + INDEX_W'(record_take);
      if (w_take) begin
        records_written <= records_written + INDEX_W'(lane_valid[0]) + INDEX_W'(lane_valid[1]);
      end
      if (USE_STRAIN && result_push && pick && !watch_valid) begin
        watch_valid <= 1'b1;
        watch_index <= results_in;
      end
      if (!USE_STRAIN && record_take && pick && !watch_valid) begin
        watch_valid <= 1'b1;
        watch_index <= records_formed;
      end
    end
  end

  // A small grid: columns of at most NZ_MAX kernels, a window of 3 to 7 and a job of at most
  // RECORDS_MAX records in the first two 4 KB pages. The configuration and the descriptor hold
  // through the job. Only the
  // chosen result carries the edge flag, which the path copies untouched into its record.
  logic [`ILL_SC_W-1:0] cfg_past;
  logic [`ILL_WRD_W-1:0] desc_past;
  logic [`ILL_GRID_N_W-1:0] grid_nz;
  logic [`ILL_STRAIN_WIN_W-1:0] window;
  logic [`ILL_KERNEL_IDX_W-1:0] records;

  assign grid_nz = strain_cfg[`ILL_SC_NZ];
  assign window = strain_cfg[`ILL_SC_WIN];
  assign records = wr_desc_data[`ILL_WRD_RECORDS];

  always_ff @(posedge aclk) begin
    cfg_past  <= strain_cfg;
    desc_past <= wr_desc_data;
  end

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
    if (aresetn) begin
      assume ((grid_nz != '0) && (int'(grid_nz) <= NZ_MAX));
      assume ((window >= 5'd3) && (window <= 5'd7) && window[0]);
      assume ((records != '0) && (int'(records) <= RECORDS_MAX));
      assume (wr_desc_data[`ILL_ADDR_W-1:ADDR_LOW_W] == '0);
      assume (!s_result_valid || (int'(results_in) < int'(records)));
      assume (s_result_data[`ILL_KR_EDGE] == (pick && !watch_valid));
      assume (!free_record_valid || (int'(records_formed) < int'(records)));
      assume (free_record_data[`ILL_REC_FLAG_EDGE] == (pick && !watch_valid));
      assume (!m_axi_bvalid || (bursts_sent != '0));
    end
    if (started) begin
      assume (strain_cfg == cfg_past);
      assume (wr_desc_data == desc_past);
    end
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      if (USE_STRAIN) begin
        records_follow_results : assert (records_formed <= results_in);
        record_in_place : assert (!record_take || (record_data[`ILL_REC_FLAG_EDGE] == (watch_valid && (records_formed == watch_index))));
      end
      if (USE_WRITER) begin
        writes_follow_records : assert (records_written <= records_formed);
        lower_lane_in_place : assert (!(w_take && lane_valid[0]) || (lane_edge[0] == (watch_valid && (lane_index[0] == watch_index))));
        upper_lane_in_place : assert (!(w_take && lane_valid[1]) || (lane_edge[1] == (watch_valid && (lane_index[1] == watch_index))));
        lanes_in_job : assert (!w_take || (int'(records_written) + int'(lane_valid[0]) + int'(lane_valid[1]) <= int'(records)));
        head_lane_skipped : assert (!(w_take && (records_written == '0)) || (lane_valid[0] == !upper_first));
        done_after_all : assert (!wr_done || (records_written == INDEX_W'(records)));
      end
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      if (USE_STRAIN) begin
        watched_record : cover (record_take && record_data[`ILL_REC_FLAG_EDGE] && (grid_nz == 9'(NZ_MAX)));
        second_record : cover (record_take && (records_formed == INDEX_W'(1)));
      end
      if (USE_WRITER) begin
        watched_written_upper : cover (w_take && lane_valid[1] && lane_edge[1] && (watch_index == INDEX_W'(3)));
        job_written : cover (wr_done && (int'(records) == RECORDS_MAX));
      end
    end
  end

endmodule
