// SOR update sum

module dof_sor_sum
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic         [PAIR_W-1:0] last_pair,
    input logic         [ ROW_W-1:0] last_row,
    input core_window_t              core,

    input logic                    in_valid,
    input logic       [ ROW_W-1:0] in_row,
    input logic       [PAIR_W-1:0] in_pair,
    input flow_pair_t              in_new,
    input flow_pair_t              in_old,

    output logic [SUM_W-1:0] update_sum,
    output logic             sum_done
);

  localparam int unsigned DELTA_W = FLOW_W + 1;
  localparam int unsigned STAGES = 4;

  // Track valid and the last pair
  logic [STAGES-1:0] valid_pipe;
  logic [STAGES-1:0] last_pipe;
  logic in_last;

  assign in_last = in_row == last_row && in_pair == last_pair;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe <= '0;
      last_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
      last_pipe  <= {last_pipe[STAGES-2:0], in_valid && in_last};
    end
  end

  // Take the differences and the core test
  logic signed [DELTA_W-1:0] delta_u[LANES];
  logic signed [DELTA_W-1:0] delta_v[LANES];
  logic [LANES-1:0] in_core;
  logic row_in_core;

  assign row_in_core = in_row >= core.row_first && in_row <= core.row_last;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      delta_u[lane] <= DELTA_W'(in_new[lane].u) - DELTA_W'(in_old[lane].u);
      delta_v[lane] <= DELTA_W'(in_new[lane].v) - DELTA_W'(in_old[lane].v);
      in_core[lane] <= row_in_core && {in_pair, 1'(lane)} >= core.col_first &&
          {in_pair, 1'(lane)} <= core.col_last;
    end
  end

  // Take magnitudes
  logic [DELTA_W-1:0] size_u[LANES];
  logic [DELTA_W-1:0] size_v[LANES];
  logic [LANES-1:0] in_core_q2;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      size_u[lane] <= delta_u[lane][DELTA_W-1] ? DELTA_W'(-delta_u[lane]) : DELTA_W'(delta_u[lane]);
      size_v[lane] <= delta_v[lane][DELTA_W-1] ? DELTA_W'(-delta_v[lane]) : DELTA_W'(delta_v[lane]);
    end
    in_core_q2 <= in_core;
  end

  // Add within each lane
  logic [DELTA_W:0] lane_total[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_total[lane] <= in_core_q2[lane] ? (DELTA_W + 1)'(size_u[lane]) +
          (DELTA_W + 1)'(size_v[lane]) : '0;
    end
  end

  // Add the lanes
  logic [DELTA_W+1:0] pair_total;

  always_ff @(posedge clk) begin
    pair_total <= (DELTA_W + 2)'(lane_total[0]) + (DELTA_W + 2)'(lane_total[1]);
  end

  // Accumulate with saturation
  logic [SUM_W:0] sum_next;

  assign sum_next = (SUM_W + 1)'(update_sum) + (SUM_W + 1)'(pair_total);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      update_sum <= '0;
      sum_done   <= 1'b0;
    end else if (valid_pipe[STAGES-1]) begin
      update_sum <= sum_next[SUM_W] ? '1 : sum_next[SUM_W-1:0];
      sum_done   <= sum_done || last_pipe[STAGES-1];
    end
  end

endmodule
