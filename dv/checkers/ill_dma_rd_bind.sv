// Checker bind for the DMA read requests

bind ill_dma_rd ill_dma_rd_checker u_dma_rd_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .job_flush(job_flush),
    .error_stop(error_stop),
    .error_held(error_held),
    .s_rd_desc_valid(s_rd_desc_valid),
    .s_rd_desc_ready(s_rd_desc_ready),
    .s_rd_desc_data(s_rd_desc_data),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_burst_valid(m_burst_valid),
    .m_burst_ready(m_burst_ready),
    .desc_active(desc_active_reg),
    .line_make(line_make),
    .line_load(line_load),
    .line_addr(line_addr_reg),
    .line_bytes_m1(bytes_m1_reg),
    .line_beats_m1(line_beats_m1),
    .split_valid(split_valid_reg),
    .split_start(split_beat_reg),
    .split_last(split_last),
    .issue(issue),
    .burst_len(burst_len)
);
