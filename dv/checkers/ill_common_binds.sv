// Checker binds for the common cells

bind ill_fifo ill_fifo_checker #(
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

bind ill_skid ill_skid_checker #(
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
