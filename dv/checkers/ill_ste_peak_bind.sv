// Peak unit checker bind

`include "ill_ste_defs.vh"

bind ill_ste_peak ill_ste_peak_checker u_peak_checker (
    .clk(aclk),
    .aresetn(aresetn),
    .flush(job_flush),
    .s_group_valid(s_group_valid),
    .s_group_ready(s_group_ready),
    .s_group_first(s_group_header[`ILL_GH_FIRST]),
    .s_group_kernel(s_group_kernel),
    .m_peak_valid(m_peak_valid),
    .m_peak_ready(m_peak_ready),
    .m_peak_data(m_peak_data),
    .freeze(freeze),
    .advance(advance),
    .best_valid(group_valid),
    .overflow(overflow),
    .ring_read_valid(ring_read_valid),
    .ring_read_tag_match(ring_read_tag_match),
    .exact_accept(exact_start)
);
