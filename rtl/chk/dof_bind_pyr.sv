// Pyramid checker bind

bind dof_pyr dof_pyr_chk u_pyr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (job.start),
    .abort         (job.abort),
    .levels        (job.par.levels),
    .pyr_idle      (job.pyr_idle),
    .frame_wr_valid(frame_wr.req_valid),
    .frame_wr_ready(frame_wr.req_ready),
    .frame_wr_addr (frame_wr.req_addr),
    .coarse_valid  (coarse_wr.req_valid),
    .coarse_ready  (coarse_wr.req_ready),
    .coarse_we     (coarse_wr.req_we),
    .coarse_addr   (coarse_wr.req_addr),
    .coarse_wdata  (coarse_wr.req_wdata),
    .planes_done   (planes_done),
    .l1_norm_valid (u_l1.col_valid),
    .l1_weight     (u_l1.col_weight_ok),
    .l2_norm_valid (u_l2.col_valid),
    .l2_weight     (u_l2.col_weight_ok)
);
