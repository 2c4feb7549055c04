// Checker binds for the common cells

bind ill_ste_fifo ill_ste_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk(clk),
    .aresetn(aresetn),
    .flush(flush),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind ill_ste_skid ill_ste_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk(clk),
    .aresetn(aresetn),
    .flush(flush),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data)
);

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
