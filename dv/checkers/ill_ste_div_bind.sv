// Checker bind for the divider

bind ill_ste_div ill_ste_div_checker #(
    .NUM_W(NUM_W),
    .DEN_W(DEN_W),
    .QUO_W(QUO_W),
    .BITS_PER_CYCLE(BITS_PER_CYCLE)
) u_div_checker (
    .clk(clk),
    .aresetn(aresetn),
    .flush(flush),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_num(s_num),
    .s_den(s_den),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_quo(m_quo),
    .m_rem(m_rem),
    .m_sat(m_sat),
    .m_zero(m_zero)
);
