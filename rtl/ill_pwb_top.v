// Plane-wave beamformer top

`include "ill_pwb_defs.vh"

module ill_pwb_top (
    input wire aclk,
    input wire aresetn,

    // Register slave
    input wire [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [`ILL_PWB_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    // Memory master
    output wire [`ILL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ILL_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`ILL_AXI_ID_W-1:0] m_axi_rid,
    input wire [`ILL_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    output wire [`ILL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ILL_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`ILL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ILL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`ILL_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    output wire irq
);

  localparam GENERATORS = `ILL_PWB_GENERATORS;
  localparam BANKS = `ILL_PWB_BANKS;
  localparam LANES = `ILL_PWB_LANES;

  // Job start and completion
  wire job_valid;
  wire job_ready;
  wire [`ILL_ADDR_W-1:0] job_addr;
  wire job_done;
  wire [`ILL_PWB_TAG_W-1:0] done_tag;
  wire [`ILL_PWB_DONE_STATUS_W-1:0] done_status;
  wire [`ILL_PWB_SATURATED_W-1:0] done_saturated;
  wire [`ILL_ADDR_W-1:0] done_err_addr;
  wire checking;
  wire plan_valid;
  wire [`ILL_PWB_ROWS_W-1:0] plan_rows;
  wire [`ILL_PWB_BANDS_W-1:0] plan_bands;
  wire count_fill;
  wire count_start;
  wire count_busy;
  wire count_stall;

  // Job configuration
  wire [`ILL_PWB_CFG_W-1:0] cfg;
  wire [`ILL_PWB_APOD_W-1:0] cfg_apod;
  wire job_flush;

  // Descriptor and fills
  wire desc_valid;
  wire desc_ready;
  wire [`ILL_ADDR_W-1:0] desc_addr;
  wire desc_beat_valid;
  wire [`ILL_AXI_DATA_W-1:0] desc_beat_data;
  wire desc_beat_last;
  wire fill_valid;
  wire fill_ready;
  wire [`ILL_PWB_FD_W-1:0] fill_data;
  wire fill_done;
  wire chw_valid;
  wire chw_half;
  wire [`ILL_PWB_CHANNEL_W-1:0] chw_channel;
  wire [`ILL_PWB_WORD_IDX_W-1:0] chw_word;
  wire [`ILL_PWB_WORD_W-1:0] chw_data;

  // Passes and rows
  wire pass_valid;
  wire pass_ready;
  wire [`ILL_PWB_PD_W-1:0] pass_data;
  wire cpass_valid;
  wire cpass_ready;
  wire [`ILL_PWB_PD_W-1:0] cpass_data;
  wire [1:0] half_filled;
  wire [1:0] half_release;
  wire row_valid;
  wire row_ready;
  wire [`ILL_PWB_POS_W-1:0] row_base0;
  wire [`ILL_PWB_POS_W-1:0] row_base1;
  wire [GENERATORS*`ILL_PWB_RX64_W-1:0] row_rx;
  wire [GENERATORS*`ILL_PWB_WEIGHT_W-1:0] row_weight;
  wire row_first;
  wire row_last;
  wire row_half;
  wire row_half_last;
  wire row_lane1;

  // Channel buffer reads
  wire rd_half;
  wire [BANKS-1:0] rd_en;
  wire [BANKS*`ILL_PWB_BANK_ADDR_W-1:0] rd_addr;
  wire [BANKS*`ILL_PWB_WORD_W-1:0] rd_data;

  // Sums, pixels and output
  wire sum_valid;
  wire sum_ready;
  wire [`ILL_PWB_LANE_SUM_W-1:0] sum0;
  wire [`ILL_PWB_LANE_SUM_W-1:0] sum1;
  wire sum_last;
  wire seg_valid;
  wire seg_ready;
  wire [`ILL_PWB_SD_W-1:0] seg_data;
  wire [LANES-1:0] pix_valid;
  wire [LANES-1:0] pix_ready;
  wire [LANES*`ILL_PWB_OUT_W-1:0] pix_data;
  wire out_done;
  wire [`ILL_PWB_SATURATED_W-1:0] saturated;

  // Errors
  wire dma_error;
  wire [`ILL_PWB_ERR_W-1:0] dma_error_data;
  wire dma_quiet;

  // Registers and job queue
  ill_pwb_regs u_regs (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .m_job_valid   (job_valid),
      .m_job_ready   (job_ready),
      .m_job_addr    (job_addr),
      .job_done      (job_done),
      .done_tag      (done_tag),
      .done_status   (done_status),
      .done_saturated(done_saturated),
      .done_err_addr (done_err_addr),
      .checking      (checking),
      .plan_valid    (plan_valid),
      .plan_rows     (plan_rows),
      .plan_bands    (plan_bands),
      .count_fill    (count_fill),
      .count_start   (count_start),
      .count_busy    (count_busy),
      .count_stall   (count_stall)
  );

  // Descriptor and sequencer
  ill_pwb_seq u_seq (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .s_job_valid      (job_valid),
      .s_job_ready      (job_ready),
      .s_job_addr       (job_addr),
      .job_done         (job_done),
      .done_tag         (done_tag),
      .done_status      (done_status),
      .done_saturated   (done_saturated),
      .done_err_addr    (done_err_addr),
      .checking         (checking),
      .plan_valid       (plan_valid),
      .plan_rows        (plan_rows),
      .plan_bands       (plan_bands),
      .count_fill       (count_fill),
      .cfg              (cfg),
      .cfg_apod         (cfg_apod),
      .job_flush        (job_flush),
      .m_desc_valid     (desc_valid),
      .m_desc_ready     (desc_ready),
      .m_desc_addr      (desc_addr),
      .s_desc_beat_valid(desc_beat_valid),
      .s_desc_beat_data (desc_beat_data),
      .s_desc_beat_last (desc_beat_last),
      .m_fill_valid     (fill_valid),
      .m_fill_ready     (fill_ready),
      .m_fill_data      (fill_data),
      .fill_done        (fill_done),
      .m_pass_valid     (pass_valid),
      .m_pass_ready     (pass_ready),
      .m_pass_data      (pass_data),
      .m_cpass_valid    (cpass_valid),
      .m_cpass_ready    (cpass_ready),
      .m_cpass_data     (cpass_data),
      .half_filled      (half_filled),
      .half_release     (half_release),
      .m_seg_valid      (seg_valid),
      .m_seg_ready      (seg_ready),
      .m_seg_data       (seg_data),
      .out_done         (out_done),
      .dma_error        (dma_error),
      .dma_error_data   (dma_error_data),
      .dma_quiet        (dma_quiet),
      .saturated        (saturated)
  );

  // Memory master
  ill_pwb_dma u_dma (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .job_flush        (job_flush),
      .s_desc_valid     (desc_valid),
      .s_desc_ready     (desc_ready),
      .s_desc_addr      (desc_addr),
      .m_desc_beat_valid(desc_beat_valid),
      .m_desc_beat_data (desc_beat_data),
      .m_desc_beat_last (desc_beat_last),
      .s_fill_valid     (fill_valid),
      .s_fill_ready     (fill_ready),
      .s_fill_data      (fill_data),
      .fill_done        (fill_done),
      .m_chw_valid      (chw_valid),
      .m_chw_half       (chw_half),
      .m_chw_channel    (chw_channel),
      .m_chw_word       (chw_word),
      .m_chw_data       (chw_data),
      .s_seg_valid      (seg_valid),
      .s_seg_ready      (seg_ready),
      .s_seg_data       (seg_data),
      .s_pix_valid      (pix_valid),
      .s_pix_ready      (pix_ready),
      .s_pix_data       (pix_data),
      .out_done         (out_done),
      .dma_error        (dma_error),
      .dma_error_data   (dma_error_data),
      .dma_quiet        (dma_quiet),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  // Channel buffer
  ill_pwb_chbuf u_chbuf (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_chw_valid  (chw_valid),
      .s_chw_half   (chw_half),
      .s_chw_channel(chw_channel),
      .s_chw_word   (chw_word),
      .s_chw_data   (chw_data),
      .rd_half      (rd_half),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data)
  );

  // Delay generator
  ill_pwb_delay u_delay (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .cfg            (cfg),
      .cfg_apod       (cfg_apod),
      .job_flush      (job_flush),
      .s_pass_valid   (pass_valid),
      .s_pass_ready   (pass_ready),
      .s_pass_data    (pass_data),
      .m_row_valid    (row_valid),
      .m_row_ready    (row_ready),
      .m_row_base0    (row_base0),
      .m_row_base1    (row_base1),
      .m_row_rx       (row_rx),
      .m_row_weight   (row_weight),
      .m_row_first    (row_first),
      .m_row_last     (row_last),
      .m_row_half     (row_half),
      .m_row_half_last(row_half_last),
      .m_row_lane1    (row_lane1)
  );

  // Tap array
  ill_pwb_taps u_taps (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .cfg            (cfg),
      .cfg_apod       (cfg_apod),
      .job_flush      (job_flush),
      .s_row_valid    (row_valid),
      .s_row_ready    (row_ready),
      .s_row_base0    (row_base0),
      .s_row_base1    (row_base1),
      .s_row_rx       (row_rx),
      .s_row_weight   (row_weight),
      .s_row_first    (row_first),
      .s_row_last     (row_last),
      .s_row_half     (row_half),
      .s_row_half_last(row_half_last),
      .s_row_lane1    (row_lane1),
      .half_filled    (half_filled),
      .half_release   (half_release),
      .rd_half        (rd_half),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr),
      .rd_data        (rd_data),
      .m_sum_valid    (sum_valid),
      .m_sum_ready    (sum_ready),
      .m_sum0         (sum0),
      .m_sum1         (sum1),
      .m_sum_last     (sum_last),
      .count_busy     (count_busy),
      .count_start    (count_start),
      .count_stall    (count_stall)
  );

  // Compounder
  ill_pwb_compound u_compound (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .cfg          (cfg),
      .cfg_apod     (cfg_apod),
      .job_flush    (job_flush),
      .s_cpass_valid(cpass_valid),
      .s_cpass_ready(cpass_ready),
      .s_cpass_data (cpass_data),
      .s_sum_valid  (sum_valid),
      .s_sum_ready  (sum_ready),
      .s_sum0       (sum0),
      .s_sum1       (sum1),
      .s_sum_last   (sum_last),
      .m_pix_valid  (pix_valid),
      .m_pix_ready  (pix_ready),
      .m_pix_data   (pix_data),
      .saturated    (saturated)
  );

endmodule
