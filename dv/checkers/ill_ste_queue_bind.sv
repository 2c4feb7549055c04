// Checker bind for the job queue

bind ill_ste_queue ill_ste_queue_checker u_queue_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .push(push),
    .push_data(push_data),
    .resume(resume),
    .flush(flush),
    .m_job_valid(m_job_valid),
    .m_job_ready(m_job_ready),
    .m_job_data(m_job_data),
    .job_done(job_done),
    .job_done_outcome(job_done_outcome),
    .count(count),
    .full(full),
    .running(running),
    .halted(halted),
    .head(head_reg),
    .entry(entry_reg)
);
