// Beamformer delay generator checker bind

bind ill_pwb_delay ill_pwb_delay_checker u_delay_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .cfg(cfg),
    .cfg_apod(cfg_apod),
    .job_flush(job_flush),
    .s_pass_valid(s_pass_valid),
    .s_pass_ready(s_pass_ready),
    .s_pass_data(s_pass_data),
    .m_row_valid(m_row_valid),
    .m_row_ready(m_row_ready),
    .m_row_base0(m_row_base0),
    .m_row_base1(m_row_base1),
    .m_row_rx(m_row_rx),
    .m_row_weight(m_row_weight),
    .m_row_first(m_row_first),
    .m_row_last(m_row_last),
    .m_row_half(m_row_half),
    .m_row_half_last(m_row_half_last),
    .m_row_lane1(m_row_lane1)
);
