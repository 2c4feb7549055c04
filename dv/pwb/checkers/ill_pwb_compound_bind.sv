// Beamformer compounder checker bind

bind ill_pwb_compound ill_pwb_compound_checker u_compound_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .cfg(cfg),
    .job_flush(job_flush),
    .s_cpass_valid(s_cpass_valid),
    .s_cpass_ready(s_cpass_ready),
    .s_cpass_data(s_cpass_data),
    .s_sum_valid(s_sum_valid),
    .s_sum_ready(s_sum_ready),
    .s_sum0(s_sum0),
    .s_sum1(s_sum1),
    .s_sum_last(s_sum_last),
    .m_pix_valid(m_pix_valid),
    .m_pix_ready(m_pix_ready),
    .m_pix_data(m_pix_data),
    .saturated(saturated),
    .acc_ce(acc_ce),
    .acc_we(acc_we),
    .acc_addr(acc_addr),
    .acc_wdata(acc_wdata),
    .acc_rdata(acc_rdata),
    .entry_push_valid(inflight_valid_reg),
    .entry_push_ready(entry_push_ready)
);
