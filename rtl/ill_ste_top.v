// Speckle-tracking engine top

`include "ill_ste_defs.vh"

module ill_ste_top #(
    parameter BMODE = 0,
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,

    // Register slave
    input  wire [`ILL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`ILL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`ILL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`ILL_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // Memory master
    output wire [  `ILL_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `ILL_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `ILL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`ILL_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    output wire [  `ILL_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `ILL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ILL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ILL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `ILL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    output wire irq
);

  localparam ACC_BUS_W = LANES * `ILL_ACC_W;

  // Job hand-off
  wire                                          job_valid;
  wire                                          job_ready;
  wire [                        `ILL_JOB_W-1:0] job_data;
  wire                                          job_done;
  wire [                                   1:0] job_done_outcome;
  wire [                                   1:0] job_done_err_resp;
  wire                                          job_done_err_write;
  wire [                       `ILL_ADDR_W-1:0] job_done_err_addr;
  wire [                                  31:0] job_cycles;
  wire [                                  31:0] busy_cycles;
  wire [                                  31:0] level0_cycles;
  wire [                                  31:0] level1_cycles;
  wire [                                  31:0] level2_cycles;
  wire                                          job_flush;

  // Fetch path
  wire                                          rd_desc_valid;
  wire                                          rd_desc_ready;
  wire [                        `ILL_RDD_W-1:0] rd_desc_data;
  wire                                          fill_desc_valid;
  wire                                          fill_desc_ready;
  wire [                       `ILL_FILL_W-1:0] fill_desc_data;
  wire                                          fill_done;
  wire                                          fill_done_search;
  wire                                          fill_done_half;
  wire                                          sample_valid;
  wire                                          sample_ready;
  wire [                   `ILL_AXI_DATA_W-1:0] sample_data;
  wire                                          sample_last;

  // Tile buffers
  wire                                          tile_wr_valid;
  wire                                          tile_wr_search;
  wire                                          tile_wr_half;
  wire [                `ILL_SEARCH_ADDR_W-1:0] tile_wr_addr;
  wire [                       `ILL_WORD_W-1:0] tile_wr_data;
  wire                                          tile_rd_valid;
  wire                                          tile_rd_advance;
  wire                                          tile_rd_half;
  wire [                `ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr;
  wire [                   `ILL_REF_ADDR_W-1:0] tile_rd_ref_addr;
  wire [`ILL_SEARCH_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_search_data;
  wire [   `ILL_REF_READ_WORDS*`ILL_WORD_W-1:0] tile_rd_ref_data;

  // Correlation path
  wire                                          kdesc_valid;
  wire                                          kdesc_ready;
  wire [                         `ILL_KD_W-1:0] kdesc_data;
  wire                                          tile_release;
  wire                                          tile_release_half;
  wire                                          array_busy;
  wire                                          group_valid;
  wire                                          group_ready;
  wire [                         `ILL_GH_W-1:0] group_header;
  wire [                         `ILL_KS_W-1:0] group_kernel;
  wire [                         ACC_BUS_W-1:0] group_corr;
  wire [                         ACC_BUS_W-1:0] group_energy;
  wire [                        `ILL_ACC_W-1:0] group_kernel_energy;
  wire                                          peak_valid;
  wire                                          peak_ready;
  wire [                         `ILL_PK_W-1:0] peak_data;

  // Result path
  wire                                          result_valid;
  wire                                          result_ready;
  wire [                         `ILL_KR_W-1:0] result_data;
  wire                                          final_valid;
  wire                                          final_ready;
  wire [                         `ILL_KR_W-1:0] final_data;
  wire [                         `ILL_SC_W-1:0] strain_cfg;
  wire                                          record_valid;
  wire                                          record_ready;
  wire [                        `ILL_REC_W-1:0] record_data;
  wire                                          wr_desc_valid;
  wire                                          wr_desc_ready;
  wire [                        `ILL_WRD_W-1:0] wr_desc_data;
  wire                                          wr_done;
  wire                                          dma_error;
  wire [                        `ILL_ERR_W-1:0] dma_error_data;
  wire                                          dma_quiet;

  // Registers and job queue
  ill_ste_regs #(
      .BMODE(BMODE),
      .LANES(LANES)
  ) u_regs (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .irq               (irq),
      .m_job_valid       (job_valid),
      .m_job_ready       (job_ready),
      .m_job_data        (job_data),
      .job_done          (job_done),
      .job_done_outcome  (job_done_outcome),
      .job_done_err_resp (job_done_err_resp),
      .job_done_err_write(job_done_err_write),
      .job_done_err_addr (job_done_err_addr),
      .job_cycles        (job_cycles),
      .busy_cycles       (busy_cycles),
      .level0_cycles     (level0_cycles),
      .level1_cycles     (level1_cycles),
      .level2_cycles     (level2_cycles)
  );

  // Hierarchy sequencer
  ill_ste_seq #(
      .BMODE(BMODE),
      .LANES(LANES)
  ) u_seq (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .s_job_valid       (job_valid),
      .s_job_ready       (job_ready),
      .s_job_data        (job_data),
      .job_done          (job_done),
      .job_done_outcome  (job_done_outcome),
      .job_done_err_resp (job_done_err_resp),
      .job_done_err_write(job_done_err_write),
      .job_done_err_addr (job_done_err_addr),
      .job_cycles        (job_cycles),
      .busy_cycles       (busy_cycles),
      .level0_cycles     (level0_cycles),
      .level1_cycles     (level1_cycles),
      .level2_cycles     (level2_cycles),
      .job_flush         (job_flush),
      .m_rd_desc_valid   (rd_desc_valid),
      .m_rd_desc_ready   (rd_desc_ready),
      .m_rd_desc_data    (rd_desc_data),
      .m_fill_desc_valid (fill_desc_valid),
      .m_fill_desc_ready (fill_desc_ready),
      .m_fill_desc_data  (fill_desc_data),
      .fill_done         (fill_done),
      .fill_done_search  (fill_done_search),
      .fill_done_half    (fill_done_half),
      .m_kdesc_valid     (kdesc_valid),
      .m_kdesc_ready     (kdesc_ready),
      .m_kdesc_data      (kdesc_data),
      .tile_release      (tile_release),
      .tile_release_half (tile_release_half),
      .array_busy        (array_busy),
      .s_result_valid    (result_valid),
      .s_result_ready    (result_ready),
      .s_result_data     (result_data),
      .m_result_valid    (final_valid),
      .m_result_ready    (final_ready),
      .m_result_data     (final_data),
      .strain_cfg        (strain_cfg),
      .m_wr_desc_valid   (wr_desc_valid),
      .m_wr_desc_ready   (wr_desc_ready),
      .m_wr_desc_data    (wr_desc_data),
      .dma_error         (dma_error),
      .dma_error_data    (dma_error_data),
      .dma_quiet         (dma_quiet),
      .wr_done           (wr_done)
  );

  // Fetch and write-back DMA
  ill_ste_dma u_dma (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .job_flush      (job_flush),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .s_rd_desc_valid(rd_desc_valid),
      .s_rd_desc_ready(rd_desc_ready),
      .s_rd_desc_data (rd_desc_data),
      .m_sample_valid (sample_valid),
      .m_sample_ready (sample_ready),
      .m_sample_data  (sample_data),
      .m_sample_last  (sample_last),
      .s_wr_desc_valid(wr_desc_valid),
      .s_wr_desc_ready(wr_desc_ready),
      .s_wr_desc_data (wr_desc_data),
      .s_record_valid (record_valid),
      .s_record_ready (record_ready),
      .s_record_data  (record_data),
      .wr_done        (wr_done),
      .dma_error      (dma_error),
      .dma_error_data (dma_error_data),
      .dma_quiet      (dma_quiet)
  );

  // Pyramid filter
  ill_ste_pyramid #(
      .BMODE(BMODE)
  ) u_pyramid (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .job_flush        (job_flush),
      .s_fill_desc_valid(fill_desc_valid),
      .s_fill_desc_ready(fill_desc_ready),
      .s_fill_desc_data (fill_desc_data),
      .s_sample_valid   (sample_valid),
      .s_sample_ready   (sample_ready),
      .s_sample_data    (sample_data),
      .s_sample_last    (sample_last),
      .m_tile_wr_valid  (tile_wr_valid),
      .m_tile_wr_search (tile_wr_search),
      .m_tile_wr_half   (tile_wr_half),
      .m_tile_wr_addr   (tile_wr_addr),
      .m_tile_wr_data   (tile_wr_data),
      .fill_done        (fill_done),
      .fill_done_search (fill_done_search),
      .fill_done_half   (fill_done_half)
  );

  // Tile buffers
  ill_ste_tilebuf u_tilebuf (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_tile_wr_valid    (tile_wr_valid),
      .s_tile_wr_search   (tile_wr_search),
      .s_tile_wr_half     (tile_wr_half),
      .s_tile_wr_addr     (tile_wr_addr),
      .s_tile_wr_data     (tile_wr_data),
      .tile_rd_valid      (tile_rd_valid),
      .tile_rd_advance    (tile_rd_advance),
      .tile_rd_half       (tile_rd_half),
      .tile_rd_search_addr(tile_rd_search_addr),
      .tile_rd_ref_addr   (tile_rd_ref_addr),
      .tile_rd_search_data(tile_rd_search_data),
      .tile_rd_ref_data   (tile_rd_ref_data)
  );

  // Correlation array
  ill_ste_corr #(
      .LANES(LANES)
  ) u_corr (
      .aclk                 (aclk),
      .aresetn              (aresetn),
      .job_flush            (job_flush),
      .s_kdesc_valid        (kdesc_valid),
      .s_kdesc_ready        (kdesc_ready),
      .s_kdesc_data         (kdesc_data),
      .tile_rd_valid        (tile_rd_valid),
      .tile_rd_advance      (tile_rd_advance),
      .tile_rd_half         (tile_rd_half),
      .tile_rd_search_addr  (tile_rd_search_addr),
      .tile_rd_ref_addr     (tile_rd_ref_addr),
      .tile_rd_search_data  (tile_rd_search_data),
      .tile_rd_ref_data     (tile_rd_ref_data),
      .m_group_valid        (group_valid),
      .m_group_ready        (group_ready),
      .m_group_header       (group_header),
      .m_group_kernel       (group_kernel),
      .m_group_corr         (group_corr),
      .m_group_energy       (group_energy),
      .m_group_kernel_energy(group_kernel_energy),
      .tile_release         (tile_release),
      .tile_release_half    (tile_release_half),
      .array_busy           (array_busy)
  );

  // Peak search and normalization
  ill_ste_peak #(
      .LANES(LANES)
  ) u_peak (
      .aclk                 (aclk),
      .aresetn              (aresetn),
      .job_flush            (job_flush),
      .s_group_valid        (group_valid),
      .s_group_ready        (group_ready),
      .s_group_header       (group_header),
      .s_group_kernel       (group_kernel),
      .s_group_corr         (group_corr),
      .s_group_energy       (group_energy),
      .s_group_kernel_energy(group_kernel_energy),
      .m_peak_valid         (peak_valid),
      .m_peak_ready         (peak_ready),
      .m_peak_data          (peak_data)
  );

  // Sub-sample interpolator
  ill_ste_subpix u_subpix (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .job_flush     (job_flush),
      .s_peak_valid  (peak_valid),
      .s_peak_ready  (peak_ready),
      .s_peak_data   (peak_data),
      .m_result_valid(result_valid),
      .m_result_ready(result_ready),
      .m_result_data (result_data)
  );

  // Strain estimator and record former
  ill_ste_strain u_strain (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .job_flush     (job_flush),
      .strain_cfg    (strain_cfg),
      .s_result_valid(final_valid),
      .s_result_ready(final_ready),
      .s_result_data (final_data),
      .m_record_valid(record_valid),
      .m_record_ready(record_ready),
      .m_record_data (record_data)
  );

endmodule
