// Beamformer register unit checker bind

`include "ill_pwb_defs.vh"

bind ill_pwb_regs ill_pwb_regs_checker u_regs_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq),
    .m_job_valid(m_job_valid),
    .m_job_ready(m_job_ready),
    .m_job_addr(m_job_addr),
    .job_done(job_done),
    .done_code(done_status[`ILL_PWB_COMP_CODE]),
    .push(push),
    .refused(refused),
    .flush(flush),
    .queue_count(queue_count),
    .job_running(job_running),
    .queue_halted(queue_halted),
    .record_count(record_count),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg)
);
