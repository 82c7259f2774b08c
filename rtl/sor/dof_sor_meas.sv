// Prior residual measurement

module dof_sor_meas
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
    input grad_pair_t              in_grad,
    input flow_pair_t              in_flow,

    output logic [SUM_W-1:0] residual_sum,
    output logic             sum_done
);

  localparam int unsigned PRODUCT_W = 2 * FLOW_W;
  localparam int unsigned TEMPORAL_W = FLOW_W + 1;
  localparam int unsigned RESIDUAL_W = PRODUCT_W - FLOW_FRAC;
  localparam int unsigned STAGES = 5;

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

  // Multiply the gradients by the prior
  logic signed [PRODUCT_W-1:0] ix_u[LANES];
  logic signed [PRODUCT_W-1:0] iy_v[LANES];
  logic signed [TEMPORAL_W-1:0] temporal[LANES];
  logic [LANES-1:0] keep;
  logic row_in_core;

  assign row_in_core = in_row >= core.row_first && in_row <= core.row_last;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      ix_u[lane] <= in_grad[lane].ix * in_flow[lane].u;
      iy_v[lane] <= in_grad[lane].iy * in_flow[lane].v;
      temporal[lane] <= TEMPORAL_W'(in_grad[lane].itp) + TEMPORAL_W'(in_flow[lane].x);
      keep[lane] <= in_grad[lane].w && row_in_core && {in_pair, 1'(lane)} >= core.col_first &&
          {in_pair, 1'(lane)} <= core.col_last;
    end
  end

  // Add the flow products
  logic signed [PRODUCT_W-1:0] flow_term[LANES];
  logic signed [PRODUCT_W-1:0] temporal_term[LANES];
  logic [LANES-1:0] keep_q2;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      flow_term[lane] <= ix_u[lane] + iy_v[lane];
      temporal_term[lane] <= PRODUCT_W'(temporal[lane]) <<< FLOW_FRAC;
    end
    keep_q2 <= keep;
  end

  // Add the temporal term
  logic signed [PRODUCT_W-1:0] numerator[LANES];
  logic [LANES-1:0] keep_q3;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      numerator[lane] <= flow_term[lane] + temporal_term[lane];
    end
    keep_q3 <= keep_q2;
  end

  // Take magnitudes
  // The numerator stays below 2^31 in magnitude, so its negation cannot overflow.
  logic [PRODUCT_W-1:0] magnitude[LANES];
  logic [LANES-1:0] keep_q4;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      magnitude[lane] <= numerator[lane][PRODUCT_W-1] ? PRODUCT_W'(-numerator[lane]) :
          PRODUCT_W'(numerator[lane]);
    end
    keep_q4 <= keep_q3;
  end

  // Add the kept lanes
  logic [RESIDUAL_W:0] pair_total;

  always_ff @(posedge clk) begin
    pair_total <= (keep_q4[0] ? (RESIDUAL_W + 1)'(magnitude[0] >> FLOW_FRAC) : '0) +
        (keep_q4[1] ? (RESIDUAL_W + 1)'(magnitude[1] >> FLOW_FRAC) : '0);
  end

  // Accumulate with saturation
  logic [SUM_W:0] sum_next;

  assign sum_next = (SUM_W + 1)'(residual_sum) + (SUM_W + 1)'(pair_total);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      residual_sum <= '0;
      sum_done <= 1'b0;
    end else if (valid_pipe[STAGES-1]) begin
      residual_sum <= sum_next[SUM_W] ? '1 : sum_next[SUM_W-1:0];
      sum_done <= sum_done || last_pipe[STAGES-1];
    end
  end

endmodule
