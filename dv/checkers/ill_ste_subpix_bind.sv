// Sub-sample interpolator checker bind

bind ill_ste_subpix ill_ste_subpix_checker u_subpix_checker (
    .clk(aclk),
    .aresetn(aresetn),
    .flush(job_flush),
    .s_peak_valid(s_peak_valid),
    .s_peak_ready(s_peak_ready),
    .s_peak_data(s_peak_data),
    .m_result_valid(m_result_valid),
    .m_result_ready(m_result_ready),
    .m_result_data(m_result_data)
);
