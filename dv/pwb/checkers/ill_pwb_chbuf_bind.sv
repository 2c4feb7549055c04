// Channel buffer checker bind

`include "ill_pwb_defs.vh"

// The checker sits in the top level to see the half ownership, the pass
// descriptors that carry each half's first sample, the recording length and
// the words the tap array's window stage needs
bind ill_pwb_top ill_pwb_chbuf_checker u_chbuf_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .job_flush(job_flush),
    .chw_valid(chw_valid),
    .chw_half(chw_half),
    .chw_channel(chw_channel),
    .chw_word(chw_word),
    .rd_half(rd_half),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .half_filled(half_filled),
    .half_release(half_release),
    .samples(cfg[`ILL_PWB_CFG_SAMPLES]),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass_data(pass_data),
    .row_go(u_taps.go),
    .row_start(u_taps.row_start),
    .row_target(u_taps.target),
    .row_need(u_taps.need)
);
