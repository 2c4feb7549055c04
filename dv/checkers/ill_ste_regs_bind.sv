// Checker bind for the register block

bind ill_ste_regs ill_ste_regs_checker #(
    .BMODE(BMODE)
) u_regs_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq),
    .m_job_valid(m_job_valid),
    .m_job_ready(m_job_ready),
    .m_job_data(m_job_data),
    .job_done(job_done),
    .job_done_outcome(job_done_outcome),
    .checking(checking),
    .entry_start(write_submit),
    .entry_done(entry_done),
    .entry_code(entry_code),
    .queue_push(entry_accept),
    .queue_flush(flush),
    .queue_count(queue_count),
    .queue_running(queue_running),
    .queue_halted(queue_halted),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg)
);
