// Tap array checker bind

bind ill_pwb_taps ill_pwb_taps_checker u_taps_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .job_flush(job_flush),
    .s_row_valid(s_row_valid),
    .s_row_ready(s_row_ready),
    .s_row_base0(s_row_base0),
    .s_row_base1(s_row_base1),
    .s_row_rx(s_row_rx),
    .s_row_weight(s_row_weight),
    .s_row_first(s_row_first),
    .s_row_last(s_row_last),
    .s_row_half(s_row_half),
    .s_row_half_last(s_row_half_last),
    .s_row_lane1(s_row_lane1),
    .half_filled(half_filled),
    .half_release(half_release),
    .rd_half(rd_half),
    .rd_en(rd_en),
    .m_sum_valid(m_sum_valid),
    .m_sum_ready(m_sum_ready),
    .m_sum0(m_sum0),
    .m_sum1(m_sum1),
    .m_sum_last(m_sum_last),
    .go(go),
    .row_last(analysis_last_reg),
    .row_half(analysis_half_reg),
    .row_half_last(analysis_half_last_reg),
    .fault(fault & live),
    .queue_push(pipe_valid_reg[LATENCY-1]),
    .queue_ready(queue_ready)
);

bind ill_pwb_taps_bank ill_pwb_taps_bank_checker u_bank_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .flush(flush),
    .take(take),
    .issue_valid(issue_valid_reg),
    .land_any(|land_valid),
    .rd_en(rd_en)
);

bind ill_pwb_taps_window ill_pwb_taps_window_checker #(
    .ROLES(ROLES)
) u_window_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .flush(flush),
    .have(have_reg),
    .asked(asked_reg)
);
