// Stall copy checker binds

bind ill_ste_corr ill_ste_stall_copy_checker u_stall_copy_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .stall_next(stall_next),
    .stall_reg(stall_reg)
);

bind ill_ste_corr_align ill_ste_stall_copy_checker u_stall_copy_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .stall_next(stall_next),
    .stall_reg(stall_reg)
);

bind ill_ste_corr_ctrl ill_ste_stall_copy_checker u_stall_copy_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .stall_next(stall_next),
    .stall_reg(stall_reg)
);

bind ill_ste_corr_energy ill_ste_stall_copy_checker u_stall_copy_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .stall_next(stall_next),
    .stall_reg(stall_reg)
);

bind ill_ste_corr_lane ill_ste_stall_copy_checker u_stall_copy_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .stall_next(stall_next),
    .stall_reg(stall_reg)
);

bind ill_ste_corr_outbuf ill_ste_stall_copy_checker u_stall_copy_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .stall_next(stall_next),
    .stall_reg(stall_reg)
);
