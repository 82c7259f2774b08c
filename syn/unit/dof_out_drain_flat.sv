// Record drain with flat ports

module dof_out_drain_flat
  import dof_pkg::*;
#(
    localparam int unsigned STATS_WORDS = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_abort,
    input logic       [AXI_ADDR_W-1:0] out_base,
    input logic       [AXI_ADDR_W-1:0] stats_base,
    input logic                        stats_en,
    input logic       [  STRIDE_W-1:0] flow_stride,
    input row_owner_e [    TILE_H-1:0] owner,

    input logic                  fb_en,
    input logic                  prior_en,
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic [FB_ALPHA_W-1:0] fb_alpha,
    input logic [ FB_BETA_W-1:0] fb_beta,
    input logic [    CONF_W-1:0] fb_conf_cap,

    input  logic       drain_desc_valid,
    output logic       drain_desc_ready,
    input  tile_desc_t drain_desc_data,

    output logic                  rec_drain_req_valid,
    input  logic                  rec_drain_req_ready,
    output logic                  rec_drain_req_we,
    output logic [REC_ADDR_W-1:0] rec_drain_req_addr,
    output logic [REC_WORD_W-1:0] rec_drain_req_wdata,
    input  logic                  rec_drain_rsp_valid,
    input  logic [REC_WORD_W-1:0] rec_drain_rsp_rdata,

    output logic    wr_cmd_valid,
    input  logic    wr_cmd_ready,
    output wr_cmd_t wr_cmd_data,

    output logic     wr_beat_valid,
    input  logic     wr_beat_ready,
    output wr_beat_t wr_beat_data,

    output logic             done_valid,
    output logic [ROW_W-1:0] done_row,

    output logic                                check_begin,
    output logic    [TILE_X_W-1:0]              check_tx,
    output logic    [TILE_Y_W-1:0]              check_ty,
    output logic                                check_end,
    output logic    [   DIM_W-1:0]              need_row,
    input  logic                                need_ready,
    output logic                                check_row_done,
    output logic    [   DIM_W-1:0]              check_done_row,
    output logic    [   LANES-1:0]              tap_read,
    output logic    [   LANES-1:0][  DIM_W-1:0] tap_x,
    output logic    [   LANES-1:0][  DIM_W-1:0] tap_y,
    input  fb_tap_t [   LANES-1:0][FB_TAPS-1:0] tap_data,
    input  logic                                check_beats_done,
    input  logic                                check_read_err,

    output logic       check_event_valid,
    input  logic       check_event_ready,
    output err_event_t check_event_data,

    output logic                            tile_taken,
    output logic                            tile_read_err,
    output logic                            tile_diverged,
    output logic                            tile_prior_rej,
    output logic                            tile_pass_limit,
    output logic                            pixels_sent,
    output record_t [      LANES-1:0]       pixels,
    output logic    [      LANES-1:0]       pixels_written,
    output logic    [      LANES-1:0]       pixels_unchecked,
    input  logic                            stats_busy,
    input  logic    [STATS_WORDS-1:0][31:0] stats_words,

    output logic idle
);

  dof_stream_if #(
      .T(tile_desc_t)
  ) drain_desc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_drain (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_cmd_t)
  ) wr_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_beat_t)
  ) wr_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) check_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign drain_desc.valid = drain_desc_valid;
  assign drain_desc.data = drain_desc_data;
  assign drain_desc_ready = drain_desc.ready;
  assign rec_drain_req_valid = rec_drain.req_valid;
  assign rec_drain_req_we = rec_drain.req_we;
  assign rec_drain_req_addr = rec_drain.req_addr;
  assign rec_drain_req_wdata = rec_drain.req_wdata;
  assign rec_drain.req_ready = rec_drain_req_ready;
  assign rec_drain.rsp_valid = rec_drain_rsp_valid;
  assign rec_drain.rsp_rdata = rec_drain_rsp_rdata;
  assign wr_cmd_valid = wr_cmd.valid;
  assign wr_cmd_data = wr_cmd.data;
  assign wr_cmd.ready = wr_cmd_ready;
  assign wr_beat_valid = wr_beat.valid;
  assign wr_beat_data = wr_beat.data;
  assign wr_beat.ready = wr_beat_ready;
  assign check_event_valid = check_event.valid;
  assign check_event_data = check_event.data;
  assign check_event.ready = check_event_ready;

  // Build the drain as dof_out does
  dof_out_drain #(
      .STATS_WORDS(STATS_WORDS)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (job_abort),
      .out_base        (out_base),
      .stats_base      (stats_base),
      .stats_en        (stats_en),
      .flow_stride     (flow_stride),
      .owner           (owner),
      .fb_en           (fb_en),
      .prior_en        (prior_en),
      .width           (width),
      .height          (height),
      .fb_alpha        (fb_alpha),
      .fb_beta         (fb_beta),
      .fb_conf_cap     (fb_conf_cap),
      .drain_desc      (drain_desc.dst),
      .rec_drain       (rec_drain.client),
      .wr_cmd          (wr_cmd.src),
      .wr_beat         (wr_beat.src),
      .done_valid      (done_valid),
      .done_row        (done_row),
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
      .check_event     (check_event.src),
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
      .idle            (idle)
  );

endmodule
