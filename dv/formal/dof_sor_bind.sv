// SOR formal binds

bind dof_sor_lag dof_sor_lag_chk u_lag_chk (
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

bind dof_sor_stage dof_sor_stage_props u_stage_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .last_pair(last_pair),
    .last_row (last_row),
    .in_ready (in_ready),
    .in_step  (in_step),
    .in_row   (in_row),
    .in_pair  (in_pair),
    .out_valid(out_valid),
    .out_row  (out_row),
    .out_pair (out_pair),
    .out_claim(out_claim),
    .out_space(out_space)
);
