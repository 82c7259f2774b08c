// Frame statistics

module dof_out_stats_flat
  import dof_pkg::*;
#(
    localparam int unsigned STATS_WORDS = 32,
    localparam int unsigned RESIDUAL_W  = 40
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [TAG_W-1:0] tag,
    input logic [31:0] source_word,
    input logic [3:0] shift,

    input logic                  tile_taken,
    input logic                  tile_read_err,
    input logic                  tile_diverged,
    input logic                  tile_prior_rej,
    input logic                  tile_pass_limit,
    input logic [RESIDUAL_W-1:0] tile_residual,

    input logic                pixels_sent,
    input record_t [LANES-1:0] pixels,
    input logic    [LANES-1:0] pixels_written,
    input logic    [LANES-1:0] pixels_unchecked,

    output logic                         busy,
    output logic [STATS_WORDS-1:0][31:0] words
);

  dof_out_stats #(
      .STATS_WORDS(STATS_WORDS),
      .RESIDUAL_W (RESIDUAL_W)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .tag             (tag),
      .source_word     (source_word),
      .shift           (shift),
      .tile_taken      (tile_taken),
      .tile_read_err   (tile_read_err),
      .tile_diverged   (tile_diverged),
      .tile_prior_rej  (tile_prior_rej),
      .tile_pass_limit (tile_pass_limit),
      .tile_residual   (tile_residual),
      .pixels_sent     (pixels_sent),
      .pixels          (pixels),
      .pixels_written  (pixels_written),
      .pixels_unchecked(pixels_unchecked),
      .busy            (busy),
      .words           (words)
  );

endmodule
