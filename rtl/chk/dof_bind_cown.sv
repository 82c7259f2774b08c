// Coarsest flow array ownership checker bind

bind dof_top dof_cown_chk u_cown_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_bus.start),
    .job_abort     (job_bus.abort),
    .levels        (job_bus.par.levels),
    .prior_en      (job_bus.job.prior_en),
    .bank_valid    (bank.valid),
    .bank_ready    (bank.ready),
    .prior_release (bank.prior_release),
    .prior_wr_valid(prior_wr.req_valid),
    .prior_wr_ready(prior_wr.req_ready),
    .prior_wr_we   (prior_wr.req_we),
    .prior_wr_addr (prior_wr.req_addr),
    .pass_start    (pass.start),
    .pass_level    (pass.pass.level),
    .pass_warp     (pass.pass.warp)
);
