// Checker bind for the strain estimator

bind ill_ste_strain ill_ste_strain_checker u_strain_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .job_flush(job_flush),
    .s_result_valid(s_result_valid),
    .s_result_ready(s_result_ready),
    .s_result_data(s_result_data),
    .m_record_valid(m_record_valid),
    .m_record_ready(m_record_ready),
    .m_record_data(m_record_data),
    .stored(stored_reg),
    .pending(pending_reg),
    .slope_count(slope_count),
    .slope_push(slope4_valid_reg),
    .slope_ready(slope_ready),
    .entered_count(count_reg),
    .sum_t(sum_t_reg),
    .sum_tt(sum_tt_reg)
);
