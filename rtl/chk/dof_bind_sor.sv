// SOR cascade checker binds

bind dof_sor dof_sor_chk u_sor_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (job.abort),
    .pass_start    (pass.start),
    .sum_valid     (pass.sum_valid),
    .sor_idle      (job.sor_idle),
    .grad_valid    (grad.valid),
    .grad_ready    (grad.ready),
    .grad_data     (grad.data),
    .flow_valid    (flow.valid),
    .flow_ready    (flow.ready),
    .flow_data     (flow.data),
    .out_valid     (out.valid),
    .out_ready     (out.ready),
    .out_data      (out.data),
    .active        (active),
    .input_join    (input_join),
    .grad_beat     (grad_beat),
    .flow_beat     (flow_beat),
    .join_row      (lag_wr_row[0]),
    .join_pair     (lag_wr_pair[0]),
    .last_pair     (last_pair),
    .last_row      (last_row),
    .last_valid    (stage_valid[SOR_STAGES-1]),
    .out_fifo_ready(out_fifo_ready),
    .out_credits   (out_credits),
    .out_fifo_count(out_fifo_count)
);

bind dof_sor_lag dof_sor_lag_chk u_sor_lag_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .last_pair   (last_pair),
    .last_row    (last_row),
    .wr_en       (wr_en),
    .wr_row      (wr_row),
    .wr_pair     (wr_pair),
    .wr_slot     (wr_slot),
    .rd_step     (rd_step),
    .rd_row      (rd_row),
    .rd_pair     (rd_pair),
    .rd_slot     (rd_slot),
    .rd_slot_next(rd_slot_next)
);

bind dof_sor_stage dof_sor_stage_chk u_sor_stage_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .last_pair (last_pair),
    .last_row  (last_row),
    .in_step   (in_step),
    .in_row    (in_row),
    .in_pair   (in_pair),
    .out_valid (out_valid),
    .out_row   (out_row),
    .out_pair  (out_pair),
    .out_claim (out_claim),
    .out_space (out_space),
    .lane_valid(lane_valid),
    .lane_early(lane_early)
);
