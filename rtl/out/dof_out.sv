// Record former, drain and statistics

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
    dof_stream_if.src      wr_beat
);

  localparam int unsigned STATS_WORDS = 32;
  localparam int unsigned RESIDUAL_W = 40;

  logic                            former_idle;
  logic                            drain_idle;
  logic                            stats_busy;
  logic    [ RESIDUAL_W-1:0]       pass_residual;
  logic                            tile_taken;
  logic                            tile_read_err;
  logic                            tile_diverged;
  logic                            tile_prior_rej;
  logic                            pixels_sent;
  record_t [      LANES-1:0]       pixels;
  logic    [      LANES-1:0]       pixels_written;
  logic    [STATS_WORDS-1:0][31:0] stats_words;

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
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (job.abort),
      .out_base      (job.job.out_base),
      .stats_base    (job.job.stats_base),
      .stats_en      (job.job.stats_en),
      .flow_stride   (job.par.flow_stride),
      .owner         (recown.owner),
      .drain_desc    (drain_desc),
      .rec_drain     (rec_drain),
      .wr_cmd        (wr_cmd),
      .wr_beat       (wr_beat),
      .done_valid    (recown.drain_done_valid),
      .done_row      (recown.drain_done_row),
      .tile_taken    (tile_taken),
      .tile_read_err (tile_read_err),
      .tile_diverged (tile_diverged),
      .tile_prior_rej(tile_prior_rej),
      .pixels_sent   (pixels_sent),
      .pixels        (pixels),
      .pixels_written(pixels_written),
      .stats_busy    (stats_busy),
      .stats_words   (stats_words),
      .idle          (drain_idle)
  );

  // Keep the job's statistics
  // The residual of the last completed pass belongs to the tile the drain takes, because the next
  // tile cannot finish a pass before this drain has returned every row.
  dof_out_stats #(
      .STATS_WORDS(STATS_WORDS),
      .RESIDUAL_W (RESIDUAL_W)
  ) u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (job.start),
      .tag           (job.job.tag),
      .shift         (job.par.stats_shift),
      .tile_taken    (tile_taken),
      .tile_read_err (tile_read_err),
      .tile_diverged (tile_diverged),
      .tile_prior_rej(tile_prior_rej),
      .tile_residual (pass_residual),
      .pixels_sent   (pixels_sent),
      .pixels        (pixels),
      .pixels_written(pixels_written),
      .busy          (stats_busy),
      .words         (stats_words)
  );

  assign job.out_idle = former_idle && drain_idle && !stats_busy;

endmodule
