// SOR stage with its update sum

module dof_sor_stage_flat
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic         [PAIR_W-1:0] last_pair,
    input logic         [ ROW_W-1:0] last_row,
    input logic         [       1:0] omega,
    input logic         [  SQ_W-1:0] lambda_sq,
    input core_window_t              core,

    input  logic                    in_ready,
    input  logic       [ ROW_W-1:0] in_row,
    input  logic       [PAIR_W-1:0] in_pair,
    output logic                    in_step,
    input  lag_word_t               in_own,
    input  flow_pair_t              in_lower,

    output logic              out_claim,
    output logic [ ROW_W-1:0] claim_row,
    output logic [PAIR_W-1:0] claim_pair,
    input  logic              out_space,

    output logic                   out_valid,
    output lag_word_t              out_word,
    output logic      [ LANES-1:0] out_saturated,
    output logic      [ ROW_W-1:0] out_row,
    output logic      [PAIR_W-1:0] out_pair,

    output logic [SUM_W-1:0] update_sum,
    output logic             sum_done,
    output logic             saturated_seen
);

  // Build the stage with the update sum
  // Stages 3 and 7 carry the sum and the other six are the same logic without it, so this stage
  // stands for all eight.
  dof_sor_stage #(
      .SUMS(1'b1)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .last_pair     (last_pair),
      .last_row      (last_row),
      .omega         (omega),
      .lambda_sq     (lambda_sq),
      .core          (core),
      .in_ready      (in_ready),
      .in_row        (in_row),
      .in_pair       (in_pair),
      .in_step       (in_step),
      .in_own        (in_own),
      .in_lower      (in_lower),
      .out_claim     (out_claim),
      .claim_row     (claim_row),
      .claim_pair    (claim_pair),
      .out_space     (out_space),
      .out_valid     (out_valid),
      .out_word      (out_word),
      .out_saturated (out_saturated),
      .out_row       (out_row),
      .out_pair      (out_pair),
      .update_sum    (update_sum),
      .sum_done      (sum_done),
      .saturated_seen(saturated_seen)
  );

endmodule
