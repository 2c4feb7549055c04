// Checker bind for the correlation array

bind ill_ste_corr ill_ste_corr_checker #(
    .LANES(LANES)
) u_corr_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .job_flush(job_flush),
    .s_kdesc_valid(s_kdesc_valid),
    .s_kdesc_ready(s_kdesc_ready),
    .s_kdesc_data(s_kdesc_data),
    .tile_rd_valid(tile_rd_valid),
    .tile_rd_advance(tile_rd_advance),
    .tile_rd_half(tile_rd_half),
    .tile_rd_search_addr(tile_rd_search_addr),
    .tile_rd_ref_addr(tile_rd_ref_addr),
    .m_group_valid(m_group_valid),
    .m_group_ready(m_group_ready),
    .m_group_header(m_group_header),
    .m_group_kernel(m_group_kernel),
    .m_group_corr(m_group_corr),
    .m_group_energy(m_group_energy),
    .m_group_kernel_energy(m_group_kernel_energy),
    .tile_release(tile_release),
    .tile_release_half(tile_release_half),
    .array_busy(array_busy),
    .beat_group_first(beat_group_first),
    .group_push(u_outbuf.push),
    .group_push_ready(u_outbuf.push_ready)
);
