// Check ring with flat ports

module dof_out_fbring_flat
  import dof_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_abort,
    input logic                  job_start,
    input logic                  fb_en,
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic [AXI_ADDR_W-1:0] prior_base,
    input logic [  STRIDE_W-1:0] flow_stride,

    output logic    check_cmd_valid,
    input  logic    check_cmd_ready,
    output rd_cmd_t check_cmd_data,

    input  logic     check_beat_valid,
    output logic     check_beat_ready,
    input  rd_beat_t check_beat_data,

    input  logic                                tile_begin,
    input  logic    [TILE_X_W-1:0]              tile_tx,
    input  logic    [TILE_Y_W-1:0]              tile_ty,
    input  logic                                tile_end,
    input  logic    [   DIM_W-1:0]              need_row,
    output logic                                need_ready,
    input  logic                                row_done,
    input  logic    [   DIM_W-1:0]              done_row,
    input  logic    [   LANES-1:0]              tap_read,
    input  logic    [   LANES-1:0][  DIM_W-1:0] tap_x,
    input  logic    [   LANES-1:0][  DIM_W-1:0] tap_y,
    output fb_tap_t [   LANES-1:0][FB_TAPS-1:0] tap_data,
    output logic                                tile_beats_done,
    output logic                                tile_read_err,

    output logic idle
);

  dof_stream_if #(
      .T(rd_cmd_t)
  ) check_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_beat_t)
  ) check_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign check_cmd_valid  = check_cmd.valid;
  assign check_cmd_data   = check_cmd.data;
  assign check_cmd.ready  = check_cmd_ready;
  assign check_beat.valid = check_beat_valid;
  assign check_beat.data  = check_beat_data;
  assign check_beat_ready = check_beat.ready;

  // Build the ring as dof_out does
  dof_out_fbring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (job_abort),
      .start          (job_start),
      .fb_en          (fb_en),
      .width          (width),
      .height         (height),
      .prior_base     (prior_base),
      .flow_stride    (flow_stride),
      .check_cmd      (check_cmd.src),
      .check_beat     (check_beat.dst),
      .tile_begin     (tile_begin),
      .tile_tx        (tile_tx),
      .tile_ty        (tile_ty),
      .tile_end       (tile_end),
      .need_row       (need_row),
      .need_ready     (need_ready),
      .row_done       (row_done),
      .done_row       (done_row),
      .tap_read       (tap_read),
      .tap_x          (tap_x),
      .tap_y          (tap_y),
      .tap_data       (tap_data),
      .tile_beats_done(tile_beats_done),
      .tile_read_err  (tile_read_err),
      .idle           (idle)
  );

endmodule
