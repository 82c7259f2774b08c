// One pyramid decimation step

module dof_pyr_level
  import dof_pkg::*;
#(
    parameter  int unsigned IN_PX   = 8,
    parameter  int unsigned IN_COLS = TILE_W,
    parameter  int unsigned IN_ROWS = TILE_H,
    localparam int unsigned OUT_PX  = IN_PX / 2,
    localparam int unsigned GROUPS  = IN_COLS / IN_PX,
    localparam int unsigned GROUP_W = $clog2(GROUPS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                             in_valid,
    input logic [        1:0]               in_frame,
    input logic [  ROW_W-1:0]               in_row,
    input logic [GROUP_W-1:0]               in_group,
    input logic [  IN_PX-1:0][SAMPLE_W-1:0] in_sample,
    input logic [  IN_PX-1:0]               in_bad,

    output logic                             out_valid,
    output logic [        1:0]               out_frame,
    output logic [  ROW_W-1:0]               out_row,
    output logic [GROUP_W-1:0]               out_group,
    output logic [ OUT_PX-1:0][SAMPLE_W-1:0] out_sample,
    output logic [ OUT_PX-1:0]               out_bad,

    output logic busy
);

  localparam int unsigned HSUM_W = SAMPLE_W + 4;
  localparam int unsigned HWEIGHT_W = 5;
  localparam int unsigned VSUM_W = SAMPLE_W + 8;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned NORM_CYCLES = 3;

  typedef struct packed {
    logic [1:0] frame;
    logic [ROW_W-1:0] row;
    logic [GROUP_W-1:0] group;
  } place_t;

  logic row_valid;
  place_t row_place;
  logic [OUT_PX-1:0][HSUM_W-1:0] row_sum;
  logic [OUT_PX-1:0][HSUM_W-1:0] row_sum_ok;
  logic [OUT_PX-1:0][HWEIGHT_W-1:0] row_weight_ok;
  logic row_busy;

  logic col_valid;
  place_t col_place;
  logic [OUT_PX-1:0][VSUM_W-1:0] col_sum;
  logic [OUT_PX-1:0][VSUM_W-1:0] col_sum_ok;
  logic [OUT_PX-1:0][WEIGHT_W-1:0] col_weight_ok;
  logic col_busy;

  logic [NORM_CYCLES-1:0] norm_valid_q;
  place_t [NORM_CYCLES-1:0] norm_place_q;

  // Filter the rows
  dof_pyr_row #(
      .IN_PX (IN_PX),
      .GROUPS(GROUPS)
  ) u_row (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_valid     (in_valid),
      .in_frame     (in_frame),
      .in_row       (in_row),
      .in_group     (in_group),
      .in_sample    (in_sample),
      .in_bad       (in_bad),
      .out_valid    (row_valid),
      .out_frame    (row_place.frame),
      .out_row      (row_place.row),
      .out_group    (row_place.group),
      .out_sum      (row_sum),
      .out_sum_ok   (row_sum_ok),
      .out_weight_ok(row_weight_ok),
      .busy         (row_busy)
  );

  // Filter the columns
  dof_pyr_col #(
      .OUT_PX (OUT_PX),
      .GROUPS (GROUPS),
      .IN_ROWS(IN_ROWS)
  ) u_col (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_valid     (row_valid),
      .in_frame     (row_place.frame),
      .in_row       (row_place.row),
      .in_group     (row_place.group),
      .in_sum       (row_sum),
      .in_sum_ok    (row_sum_ok),
      .in_weight_ok (row_weight_ok),
      .out_valid    (col_valid),
      .out_frame    (col_place.frame),
      .out_row      (col_place.row),
      .out_group    (col_place.group),
      .out_sum      (col_sum),
      .out_sum_ok   (col_sum_ok),
      .out_weight_ok(col_weight_ok),
      .busy         (col_busy)
  );

  // Normalize every output pixel
  for (genvar pixel = 0; pixel < OUT_PX; pixel++) begin : g_norm
    dof_pyr_norm u_norm (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (col_valid),
        .in_sum      (col_sum[pixel]),
        .in_sum_ok   (col_sum_ok[pixel]),
        .in_weight_ok(col_weight_ok[pixel]),
        .out_sample  (out_sample[pixel]),
        .out_bad     (out_bad[pixel])
    );
  end

  // Carry the place alongside
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      norm_valid_q <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[NORM_CYCLES-2:0], col_valid};
    end
  end

  always_ff @(posedge clk) begin
    norm_place_q <= {norm_place_q[NORM_CYCLES-2:0], col_place};
  end

  assign out_valid = norm_valid_q[NORM_CYCLES-1];
  assign {out_frame, out_row, out_group} = norm_place_q[NORM_CYCLES-1];
  assign busy = row_busy || col_busy || norm_valid_q != '0;

endmodule
