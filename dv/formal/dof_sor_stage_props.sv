// SOR stage properties

module dof_sor_stage_props
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [PAIR_W-1:0] last_pair,
    input logic [ ROW_W-1:0] last_row,
    input logic              in_ready,
    input logic              in_step,
    input logic [ ROW_W-1:0] in_row,
    input logic [PAIR_W-1:0] in_pair,
    input logic              out_valid,
    input logic [ ROW_W-1:0] out_row,
    input logic [PAIR_W-1:0] out_pair,
    input logic              out_claim,
    input logic              out_space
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

  // Read the previous output row only once written
  assert property (@(posedge clk) !rst_n || !upper_read || upper_written);

  // Replace an own-row entry only after its last read
  assert property (@(posedge clk) !rst_n || !out_valid || (own_free && out_row <= last_row));
  assert property (@(posedge clk) !rst_n || own_in_range);

  // Step only on written input and claimed output space
  assert property (@(posedge clk) !rst_n || !in_step || in_ready);
  assert property (@(posedge clk) !rst_n || !out_claim || out_space);

endmodule
