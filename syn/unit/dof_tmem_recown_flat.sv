// Record-row ownership with flat ports

module dof_tmem_recown_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_start,
    input logic prior_to_loader,

    input  logic                    recown_loader_done_valid,
    input  logic       [ ROW_W-1:0] recown_loader_done_row,
    input  logic                    recown_solver_release,
    input  logic                    recown_drain_done_valid,
    input  logic       [ ROW_W-1:0] recown_drain_done_row,
    output row_owner_e [TILE_H-1:0] recown_owner
);

  dof_recown_if recown (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign recown.loader_done_valid = recown_loader_done_valid;
  assign recown.loader_done_row = recown_loader_done_row;
  assign recown.solver_release = recown_solver_release;
  assign recown.drain_done_valid = recown_drain_done_valid;
  assign recown.drain_done_row = recown_drain_done_row;
  assign recown_owner = recown.owner;

  dof_tmem_recown u_recown (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .prior_to_loader(prior_to_loader),
      .recown         (recown.table_owner)
  );

endmodule
