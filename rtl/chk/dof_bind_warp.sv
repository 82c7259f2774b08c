// Warp checker bind

bind dof_warp dof_warp_chk u_warp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort      (job.abort),
    .warp_idle  (job.warp_idle),
    .pass_start (pass.start),
    .pass_kind  (pass.pass.kind),
    .pass_level (pass.pass.level),
    .pass_warp  (pass.pass.warp),
    .words_valid(words.valid),
    .words_ready(words.ready),
    .words_data (words.data),
    .prop_valid (prop.valid),
    .prop_ready (prop.ready),
    .prop_data  (prop.data),
    .frame_valid(frame.valid),
    .frame_ready(frame.ready),
    .frame_data (frame.data)
);
