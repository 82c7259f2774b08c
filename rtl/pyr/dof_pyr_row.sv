// Pyramid horizontal filter

module dof_pyr_row
  import dof_pkg::*;
#(
    parameter int unsigned IN_PX = 8,
    parameter int unsigned GROUPS = 32,
    localparam int unsigned OUT_PX = IN_PX / 2,
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned HSUM_W = SAMPLE_W + 4,
    localparam int unsigned HWEIGHT_W = 5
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

    output logic                              out_valid,
    output logic [        1:0]                out_frame,
    output logic [  ROW_W-1:0]                out_row,
    output logic [GROUP_W-1:0]                out_group,
    output logic [ OUT_PX-1:0][   HSUM_W-1:0] out_sum,
    output logic [ OUT_PX-1:0][   HSUM_W-1:0] out_sum_ok,
    output logic [ OUT_PX-1:0][HWEIGHT_W-1:0] out_weight_ok,

    output logic busy
);

  localparam int unsigned TAPS = IN_PX + 3;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  typedef struct packed {
    logic [1:0] frame;
    logic [ROW_W-1:0] row;
    logic [GROUP_W-1:0] group;
  } place_t;

  logic held_valid_q;
  place_t held_place_q;
  logic [IN_PX-1:0][SAMPLE_W-1:0] held_sample_q;
  logic [IN_PX-1:0] held_bad_q;
  logic [1:0][SAMPLE_W-1:0] left_sample_q;
  logic [1:0] left_bad_q;

  logic emit;
  logic held_last;
  logic [TAPS-1:0][SAMPLE_W-1:0] tap_sample;
  logic [TAPS-1:0] tap_ok;

  logic tap_valid_q;
  place_t tap_place_q;
  logic [TAPS-1:0][SAMPLE_W-1:0] tap_sample_q;
  logic [TAPS-1:0] tap_ok_q;

  logic pair_valid_q;
  place_t pair_place_q;
  logic [OUT_PX-1:0][SAMPLE_W:0] outer_q;
  logic [OUT_PX-1:0][SAMPLE_W:0] inner_q;
  logic [OUT_PX-1:0][SAMPLE_W+1:0] centre_q;
  logic [OUT_PX-1:0][SAMPLE_W:0] outer_ok_q;
  logic [OUT_PX-1:0][SAMPLE_W:0] inner_ok_q;
  logic [OUT_PX-1:0][SAMPLE_W+1:0] centre_ok_q;
  logic [OUT_PX-1:0][HWEIGHT_W-1:0] weight_q;

  // Hold each group until the first pixel of the next one is known
  // The last group of a row needs no neighbour, so it leaves on the next cycle.
  assign held_last = held_place_q.group == LAST_GROUP;
  assign emit = held_valid_q && (in_valid || held_last);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid_q <= 1'b0;
    end else if (in_valid) begin
      held_valid_q <= 1'b1;
    end else if (emit) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held_place_q  <= '{frame: in_frame, row: in_row, group: in_group};
      held_sample_q <= in_sample;
      held_bad_q    <= in_bad;
      left_sample_q <= held_sample_q[IN_PX-1:IN_PX-2];
      left_bad_q    <= held_bad_q[IN_PX-1:IN_PX-2];
    end
  end

  // Line up the taps with the edges clamped
  always_comb begin
    if (held_place_q.group == '0) begin
      tap_sample[1:0] = {2{held_sample_q[0]}};
      tap_ok[1:0] = {2{!held_bad_q[0]}};
    end else begin
      tap_sample[1:0] = left_sample_q;
      tap_ok[1:0] = ~left_bad_q;
    end
    tap_sample[IN_PX+1:2] = held_sample_q;
    tap_ok[IN_PX+1:2] = ~held_bad_q;
    if (held_last) begin
      tap_sample[TAPS-1] = held_sample_q[IN_PX-1];
      tap_ok[TAPS-1] = !held_bad_q[IN_PX-1];
    end else begin
      tap_sample[TAPS-1] = in_sample[0];
      tap_ok[TAPS-1] = !in_bad[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tap_valid_q  <= 1'b0;
      pair_valid_q <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      tap_valid_q  <= emit;
      pair_valid_q <= tap_valid_q;
      out_valid    <= pair_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      tap_place_q  <= held_place_q;
      tap_sample_q <= tap_sample;
      tap_ok_q     <= tap_ok;
    end
  end

  // Add the symmetric tap pairs
  always_ff @(posedge clk) begin
    if (tap_valid_q) begin
      pair_place_q <= tap_place_q;
      for (int pixel = 0; pixel < OUT_PX; pixel++) begin
        logic [4:0][SAMPLE_W-1:0] sample;
        logic [4:0][SAMPLE_W-1:0] sample_ok;
        logic [4:0] ok;
        for (int tap = 0; tap < 5; tap++) begin
          sample[tap] = tap_sample_q[2*pixel+tap];
          ok[tap] = tap_ok_q[2*pixel+tap];
          sample_ok[tap] = ok[tap] ? sample[tap] : '0;
        end
        outer_q[pixel] <= (SAMPLE_W + 1)'(sample[0]) + (SAMPLE_W + 1)'(sample[4]);
        inner_q[pixel] <= (SAMPLE_W + 1)'(sample[1]) + (SAMPLE_W + 1)'(sample[3]);
        centre_q[pixel] <= (SAMPLE_W + 2)'(sample[2]) + ((SAMPLE_W + 2)'(sample[2]) << 1);
        outer_ok_q[pixel] <= (SAMPLE_W + 1)'(sample_ok[0]) + (SAMPLE_W + 1)'(sample_ok[4]);
        inner_ok_q[pixel] <= (SAMPLE_W + 1)'(sample_ok[1]) + (SAMPLE_W + 1)'(sample_ok[3]);
        centre_ok_q[pixel] <= (SAMPLE_W + 2)'(sample_ok[2]) + ((SAMPLE_W + 2)'(sample_ok[2]) << 1);
        weight_q[pixel] <= HWEIGHT_W'(ok[0]) + HWEIGHT_W'(ok[4]) +
            (HWEIGHT_W'(ok[1]) << 2) + (HWEIGHT_W'(ok[3]) << 2) + (ok[2] ? HWEIGHT_W'(6) : '0);
      end
    end
  end

  // Weight the pairs 1, 4 and 6
  always_ff @(posedge clk) begin
    if (pair_valid_q) begin
      {out_frame, out_row, out_group} <= pair_place_q;
      for (int pixel = 0; pixel < OUT_PX; pixel++) begin
        out_sum[pixel] <= HSUM_W'(outer_q[pixel]) + (HSUM_W'(inner_q[pixel]) << 2) +
            (HSUM_W'(centre_q[pixel]) << 1);
        out_sum_ok[pixel] <= HSUM_W'(outer_ok_q[pixel]) + (HSUM_W'(inner_ok_q[pixel]) << 2) +
            (HSUM_W'(centre_ok_q[pixel]) << 1);
      end
      out_weight_ok <= weight_q;
    end
  end

  assign busy = held_valid_q || tap_valid_q || pair_valid_q || out_valid;

endmodule
