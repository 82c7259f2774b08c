// Check ring checker bind

bind dof_out_fbring dof_fbring_chk #(
    .RING_ROWS(RING_ROWS)
) u_fbring_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort          (abort),
    .start          (start),
    .fb_en          (fb_en),
    .width          (width),
    .height         (height),
    .prior_base     (prior_base),
    .flow_stride    (flow_stride),
    .cmd_valid      (check_cmd.valid),
    .cmd_ready      (check_cmd.ready),
    .cmd_data       (check_cmd.data),
    .beat_valid     (check_beat.valid),
    .beat_ready     (check_beat.ready),
    .beat_data      (check_beat.data),
    .tile_begin     (tile_begin),
    .tile_tx        (tile_tx),
    .tile_ty        (tile_ty),
    .tile_end       (tile_end),
    .need_row       (need_row),
    .need_ready     (need_ready),
    .row_done       (row_done),
    .done_row       (done_row),
    .tap_read       (tap_read),
    .tap_y          (tap_y),
    .tile_beats_done(tile_beats_done),
    .tile_read_err  (tile_read_err),
    .idle           (idle)
);
