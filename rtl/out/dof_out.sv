// Record former, drain, check ring and statistics

module dof_out
  import dof_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          dof_job_if.out    job,
          dof_pass_if.sink  pass,
          dof_stream_if.dst sor,

    dof_mem_port_if.client rec_former,
    dof_mem_port_if.client rec_drain,
    dof_recown_if.drain    recown,
    dof_stream_if.dst      drain_desc,
    dof_stream_if.src      wr_cmd,
    dof_stream_if.src      wr_beat,
    dof_stream_if.src      check_cmd,
    dof_stream_if.dst      check_beat,
    dof_stream_if.src      check_event
);

  localparam int unsigned STATS_WORDS = 32;
  localparam int unsigned RESIDUAL_W = 40;

  logic                                   former_idle;
  logic                                   drain_idle;
  logic                                   stats_busy;
  logic    [ RESIDUAL_W-1:0]              pass_residual;
  logic                                   tile_taken;
  logic                                   tile_read_err;
  logic                                   tile_diverged;
  logic                                   tile_prior_rej;
  logic                                   tile_pass_limit;
  logic                                   pixels_sent;
  record_t [      LANES-1:0]              pixels;
  logic    [      LANES-1:0]              pixels_written;
  logic    [      LANES-1:0]              pixels_unchecked;
  logic    [STATS_WORDS-1:0][       31:0] stats_words;
  logic                                   check_fetch;

  // Check ring
  logic                                   ring_idle;
  logic                                   check_begin;
  logic    [   TILE_X_W-1:0]              check_tx;
  logic    [   TILE_Y_W-1:0]              check_ty;
  logic                                   check_end;
  logic    [      DIM_W-1:0]              need_row;
  logic                                   need_ready;
  logic                                   check_row_done;
  logic    [      DIM_W-1:0]              check_done_row;
  logic    [      LANES-1:0]              tap_read;
  logic    [      LANES-1:0][  DIM_W-1:0] tap_x;
  logic    [      LANES-1:0][  DIM_W-1:0] tap_y;
  fb_tap_t [      LANES-1:0][FB_TAPS-1:0] tap_data;
  logic                                   check_beats_done;
  logic                                   check_read_err;

  // Form records of every L0 pass
  dof_out_former #(
      .RESIDUAL_W(RESIDUAL_W)
  ) u_former (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (job.abort),
      .gradient_shift(job.par.conf_gshift),
      .residual_shift(job.par.conf_rshift),
      .start         (pass.start),
      .row_first     (pass.desc.row_first[0]),
      .row_last      (pass.desc.row_last[0]),
      .col_first     (pass.desc.col_first[0]),
      .col_last      (pass.desc.col_last[0]),
      .owner         (recown.owner),
      .sor           (sor),
      .rec_former    (rec_former),
      .sink_done     (pass.sink_done),
      .pass_residual (pass_residual),
      .idle          (former_idle)
  );

  // Drain finished tiles
  dof_out_drain #(
      .STATS_WORDS(STATS_WORDS)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (job.abort),
      .out_base        (job.job.out_base),
      .stats_base      (job.job.stats_base),
      .stats_en        (job.job.stats_en),
      .flow_stride     (job.par.flow_stride),
      .owner           (recown.owner),
      .fb_en           (job.job.fb_en),
      .prior_en        (job.job.prior_en),
      .width           (job.par.width),
      .height          (job.par.height),
      .fb_alpha        (job.par.fb_alpha),
      .fb_beta         (job.par.fb_beta),
      .fb_conf_cap     (job.par.fb_conf_cap),
      .drain_desc      (drain_desc),
      .rec_drain       (rec_drain),
      .wr_cmd          (wr_cmd),
      .wr_beat         (wr_beat),
      .done_valid      (recown.drain_done_valid),
      .done_row        (recown.drain_done_row),
      .check_begin     (check_begin),
      .check_tx        (check_tx),
      .check_ty        (check_ty),
      .check_end       (check_end),
      .need_row        (need_row),
      .need_ready      (need_ready),
      .check_row_done  (check_row_done),
      .check_done_row  (check_done_row),
      .tap_read        (tap_read),
      .tap_x           (tap_x),
      .tap_y           (tap_y),
      .tap_data        (tap_data),
      .check_beats_done(check_beats_done),
      .check_read_err  (check_read_err),
      .check_event     (check_event),
      .tile_taken      (tile_taken),
      .tile_read_err   (tile_read_err),
      .tile_diverged   (tile_diverged),
      .tile_prior_rej  (tile_prior_rej),
      .tile_pass_limit (tile_pass_limit),
      .pixels_sent     (pixels_sent),
      .pixels          (pixels),
      .pixels_written  (pixels_written),
      .pixels_unchecked(pixels_unchecked),
      .stats_busy      (stats_busy),
      .stats_words     (stats_words),
      .idle            (drain_idle)
  );

  // Keep the job's statistics
  // The residual of the last completed pass belongs to the tile the drain takes, because the next
  // tile cannot finish a pass before this drain has returned every row.
  dof_out_stats #(
      .STATS_WORDS(STATS_WORDS),
      .RESIDUAL_W (RESIDUAL_W)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (job.start),
      .tag             (job.job.tag),
      .source_word     (job.job.source_word),
      .shift           (job.par.stats_shift),
      .tile_taken      (tile_taken),
      .tile_read_err   (tile_read_err),
      .tile_diverged   (tile_diverged),
      .tile_prior_rej  (tile_prior_rej),
      .tile_pass_limit (tile_pass_limit),
      .tile_residual   (pass_residual),
      .pixels_sent     (pixels_sent),
      .pixels          (pixels),
      .pixels_written  (pixels_written),
      .pixels_unchecked(pixels_unchecked),
      .busy            (stats_busy),
      .words           (stats_words)
  );

  // Fetch each drained tile's check window from the prior
  // A check job that resolved no prior reads no check rows, so the ring sees it as a job without
  // the check.
  assign check_fetch = job.job.fb_en && job.job.prior_en;

  dof_out_fbring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (job.abort),
      .start          (job.start),
      .fb_en          (check_fetch),
      .width          (job.par.width),
      .height         (job.par.height),
      .prior_base     (job.job.prior_base),
      .flow_stride    (job.par.flow_stride),
      .check_cmd      (check_cmd),
      .check_beat     (check_beat),
      .tile_begin     (check_begin),
      .tile_tx        (check_tx),
      .tile_ty        (check_ty),
      .tile_end       (check_end),
      .need_row       (need_row),
      .need_ready     (need_ready),
      .row_done       (check_row_done),
      .done_row       (check_done_row),
      .tap_read       (tap_read),
      .tap_x          (tap_x),
      .tap_y          (tap_y),
      .tap_data       (tap_data),
      .tile_beats_done(check_beats_done),
      .tile_read_err  (check_read_err),
      .idle           (ring_idle)
  );

  assign job.out_idle = former_idle && drain_idle && !stats_busy && ring_idle;

endmodule
