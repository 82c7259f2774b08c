// Coarse array checker bind

// The checker is bound at the top because the ownership of the coarsest array follows the bank
// hand-over and prior_release, which the unit does not see.
bind dof_top dof_tmem_coarse_chk u_tmem_coarse_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_bus.start),
    .abort          (job_bus.abort),
    .levels         (job_bus.par.levels),
    .bank_valid     (bank.valid),
    .bank_ready     (bank.ready),
    .prior_release  (bank.prior_release),
    .pass_start     (pass.start),
    .pass_kind      (pass.pass.kind),
    .pass_source    (pass.pass.src),
    .pass_level     (pass.pass.level),
    .pass_first     (pass.pass.first_of_level),
    .coarse_done    (pass.coarse_done),
    .sink_valid     (sor_coarse.valid),
    .sink_ready     (sor_coarse.ready),
    .sink_data      (sor_coarse.data),
    .stored_valid   (grad_stored.valid),
    .stored_ready   (grad_stored.ready),
    .stored_data    (grad_stored.data),
    .read_valid     (coarse_rd.req_valid),
    .read_ready     (coarse_rd.req_ready),
    .read_we        (coarse_rd.req_we),
    .read_addr      (coarse_rd.req_addr),
    .read_rsp_valid (coarse_rd.rsp_valid),
    .read_rsp_data  (coarse_rd.rsp_rdata),
    .prior_valid    (prior_wr.req_valid),
    .prior_ready    (prior_wr.req_ready),
    .prior_we       (prior_wr.req_we),
    .prior_addr     (prior_wr.req_addr),
    .prior_wdata    (prior_wr.req_wdata),
    .prior_rsp_valid(prior_wr.rsp_valid)
);
