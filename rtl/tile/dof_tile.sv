// Tiling and tile loader

module dof_tile
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.tile job,

    dof_stream_if.src rd_cmd,
    dof_stream_if.dst rd_beat,

    dof_mem_port_if.client frame_wr,
    dof_mem_port_if.client rec_wr,
    dof_mem_port_if.client prior_wr,

    input logic planes_done,

    dof_bank_if.loader   bank,
    dof_recown_if.loader recown,
    dof_stream_if.src    tile_event
);

  // Keep the beat fields the writers use
  typedef struct packed {
    stream_e stream;
    logic [AXI_DATA_W-1:0] data;
    logic [4:0] nbytes;
    logic err;
    logic row_last;
  } beat_t;

  logic prior_records;
  logic prior_coarse;
  logic [1:0] prior_shift;
  logic prior_owned_q;
  logic planes_seen_q;
  logic planes_ok;
  logic beat_valid;
  logic beat_ready;
  beat_t beat;
  logic is_prior;
  logic frame_beat_ready;
  logic prior_beat_ready;
  logic record_beat_ready;
  logic coarse_beat_ready;

  logic tile_begin;
  logic tile_bank;
  logic tile_left_pad;
  logic [COL_W-1:0] tile_col_last;
  logic frames_done;
  logic prior_done;
  logic record_prior_done;
  logic coarse_prior_done;
  logic tile_err_q;

  logic seq_busy;
  logic frame_busy;
  logic prior_busy;
  logic record_prior_busy;
  logic coarse_prior_busy;

  // Send the prior to the record array or to the coarsest flow array
  assign prior_records = job.par.levels == 2'd1 && job.job.prior_en;
  assign prior_coarse  = job.par.levels != 2'd1 && job.job.prior_en;
  assign prior_shift   = job.par.levels - 2'd1;

  // Decouple the beat stream
  dof_skid #(
      .WIDTH($bits(beat_t))
  ) u_beat_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_beat.valid),
      .in_ready(rd_beat.ready),
      .in_data({
        rd_beat.data.stream,
        rd_beat.data.data,
        rd_beat.data.nbytes,
        rd_beat.data.err,
        rd_beat.data.row_last
      }),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat)
  );

  // Route beats to their writer
  // Beats that arrive during an abort belong to the abandoned tile and are dropped.
  assign is_prior   = beat.stream == STREAM_PRIOR;
  assign beat_ready = job.abort || (is_prior ? prior_beat_ready : frame_beat_ready);

  // Collect the tile's read errors
  always_ff @(posedge clk) begin
    if (!rst_n || tile_begin) begin
      tile_err_q <= 1'b0;
    end else if (beat_valid && beat_ready && !job.abort && beat.err) begin
      tile_err_q <= 1'b1;
    end
  end

  // Sequence the tiles
  dof_tile_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (job.start),
      .abort        (job.abort),
      .tag          (job.job.tag),
      .prev_base    (job.job.prev_base),
      .cur_base     (job.job.cur_base),
      .next_base    (job.job.next_base),
      .mask_base    (job.job.mask_base),
      .prior_base   (job.job.prior_base),
      .mask_en      (job.job.mask_en),
      .prior_load   (job.job.prior_en),
      .prior_shift  (prior_shift),
      .prior_owned  (prior_owned_q),
      .planes_ok    (planes_ok),
      .width        (job.par.width),
      .height       (job.par.height),
      .depth12      (job.par.depth12),
      .frame_stride (job.par.frame_stride),
      .mask_stride  (job.par.mask_stride),
      .flow_stride  (job.par.flow_stride),
      .rd_cmd       (rd_cmd),
      .bank         (bank),
      .tile_event   (tile_event),
      .row_owner    (recown.owner),
      .tile_begin   (tile_begin),
      .tile_bank    (tile_bank),
      .tile_left_pad(tile_left_pad),
      .tile_col_last(tile_col_last),
      .frames_done  (frames_done),
      .prior_done   (prior_done),
      .tile_err     (tile_err_q),
      .busy         (seq_busy)
  );

  // Write frames and mask
  dof_tile_frame_wr u_frame_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (job.abort),
      .depth12      (job.par.depth12),
      .mask_en      (job.job.mask_en),
      .tile_begin   (tile_begin),
      .tile_bank    (tile_bank),
      .tile_left_pad(tile_left_pad),
      .tile_col_last(tile_col_last),
      .beat_valid   (beat_valid && !is_prior),
      .beat_ready   (frame_beat_ready),
      .beat_stream  (beat.stream),
      .beat_data    (beat.data),
      .beat_nbytes  (beat.nbytes),
      .beat_row_last(beat.row_last),
      .frame_wr     (frame_wr),
      .done         (frames_done),
      .busy         (frame_busy)
  );

  // Write the prior
  assign prior_beat_ready = prior_records ? record_beat_ready : coarse_beat_ready;
  assign prior_done = record_prior_done && coarse_prior_done;
  assign prior_busy = record_prior_busy || coarse_prior_busy;

  dof_tile_prior_wr u_prior_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (job.abort),
      .enable           (prior_records),
      .tile_begin       (tile_begin),
      .tile_left_pad    (tile_left_pad),
      .beat_valid       (beat_valid && is_prior && prior_records),
      .beat_ready       (record_beat_ready),
      .beat_records     ({beat.data[2*REC_W-9:REC_W], beat.data[REC_W-9:0]}),
      .beat_nbytes      (beat.nbytes),
      .beat_row_last    (beat.row_last),
      .rec_wr           (rec_wr),
      .loader_done_valid(recown.loader_done_valid),
      .loader_done_row  (recown.loader_done_row),
      .done             (record_prior_done),
      .busy             (record_prior_busy)
  );

  dof_tile_prior_coarse u_prior_coarse (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (job.abort),
      .enable       (prior_coarse),
      .shift        (prior_shift),
      .tile_begin   (tile_begin),
      .col_first    (tile_left_pad ? COL_W'(HALO) : '0),
      .col_last     (tile_col_last),
      .beat_valid   (beat_valid && is_prior && prior_coarse),
      .beat_ready   (coarse_beat_ready),
      .beat_records ({beat.data[2*REC_W-9:REC_W], beat.data[REC_W-9:0]}),
      .beat_nbytes  (beat.nbytes),
      .beat_row_last(beat.row_last),
      .prior_wr     (prior_wr),
      .done         (coarse_prior_done),
      .busy         (coarse_prior_busy)
  );

  // Own the coarsest flow array
  // The array is the loader's from job start. It passes with each offered bank, because the
  // offered tile's prior sits in it, and returns with the solver's prior_release.
  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      prior_owned_q <= 1'b1;
    end else if (bank.valid) begin
      prior_owned_q <= 1'b0;
    end else if (bank.prior_release) begin
      prior_owned_q <= 1'b1;
    end
  end

  // Offer a multi-level tile only once its coarse planes are written
  always_ff @(posedge clk) begin
    if (!rst_n || job.abort || tile_begin) begin
      planes_seen_q <= 1'b0;
    end else if (planes_done) begin
      planes_seen_q <= 1'b1;
    end
  end

  assign planes_ok = job.par.levels == 2'd1 || planes_seen_q;

  assign job.tile_idle = !(seq_busy || frame_busy || prior_busy || beat_valid);

endmodule
