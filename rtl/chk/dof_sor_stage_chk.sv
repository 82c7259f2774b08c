// SOR stage checker

module dof_sor_stage_chk
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [PAIR_W-1:0] last_pair,
    input logic [ ROW_W-1:0] last_row,
    input logic              in_step,
    input logic [ ROW_W-1:0] in_row,
    input logic [PAIR_W-1:0] in_pair,
    input logic              out_valid,
    input logic [ ROW_W-1:0] out_row,
    input logic [PAIR_W-1:0] out_pair,
    input logic              out_claim,
    input logic              out_space,
    input logic [ LANES-1:0] lane_valid,
    input logic [ LANES-1:0] lane_early
);

  // Derive the own-row positions
  logic             upper_read;
  logic [ROW_W-1:0] upper_row;
  logic             upper_written;
  logic             own_free;
  logic             own_in_range;

  assign upper_read = in_step && in_row != '0;
  assign upper_row = in_row - ROW_W'(1);
  assign upper_written = {out_row, out_pair} > {upper_row, in_pair};
  assign own_free = {in_row, in_pair} > {out_row, out_pair};
  assign own_in_range = out_pair <= last_pair && out_row <= last_row + ROW_W'(1) &&
      in_pair <= last_pair && in_row <= last_row + ROW_W'(1);

  // Invariants in single-expression form
  // The upper diagonals come from the stage's previous output row once written
  f_upper_written :
  assert property (@(posedge clk) !rst_n || !upper_read || upper_written);

  // An own-row entry is replaced only after its last read
  f_own_free :
  assert property (@(posedge clk) !rst_n || !out_valid || (own_free && out_row <= last_row));

  f_positions :
  assert property (@(posedge clk) !rst_n || own_in_range);

  // A pair starts only with its output space reserved
  f_space :
  assert property (@(posedge clk) !rst_n || !out_claim || out_space);

  f_lock_step :
  assert property (@(posedge clk) !rst_n || (lane_valid[0] == lane_valid[1] &&
                   lane_early[0] == lane_early[1]));

`ifndef FORMAL
  // Invariants, concurrent form
  a_upper_written :
  assert property (@(posedge clk) disable iff (!rst_n) upper_read |-> upper_written)
  else $error("dof_sor_stage: own row %0d pair %0d read before it was written", upper_row, in_pair);

  a_own_free :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> own_free)
  else
    $error("dof_sor_stage: own row entry %0d replaced before row %0d read it", out_pair, out_row);

  a_output_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_row <= last_row)
  else $error("dof_sor_stage: output past the last row");

  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n) own_in_range)
  else $error("dof_sor_stage: position out of range");

  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) out_claim |-> out_space)
  else $error("dof_sor_stage: pair started without output space");

  a_lock_step :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid[0] == lane_valid[1] &&
                   lane_early[0] == lane_early[1])
  else $error("dof_sor_stage: lanes out of step");
`endif

endmodule
