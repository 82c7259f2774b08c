// Row ownership of the L0 record array

// Every row has exactly one owner. A row moves from the drain to its next
// writer (the loader on one-level jobs with a prior, the solver otherwise),
// from the loader to the solver, and all rows move from the solver to the
// drain when a tile's last L0 pass ends.
interface dof_recown_if (
    input logic clk,
    input logic rst_n
);
  import dof_pkg::*;

  logic                    loader_done_valid;
  logic       [ ROW_W-1:0] loader_done_row;
  logic                    solver_release;
  logic                    drain_done_valid;
  logic       [ ROW_W-1:0] drain_done_row;
  row_owner_e [TILE_H-1:0] owner;

  modport table_owner(
      input loader_done_valid,
      input loader_done_row,
      input solver_release,
      input drain_done_valid,
      input drain_done_row,
      output owner
  );
  modport loader(output loader_done_valid, output loader_done_row, input owner);
  modport solver(output solver_release, input owner);
  modport drain(output drain_done_valid, output drain_done_row, input owner);
  modport mon(
      input loader_done_valid,
      input loader_done_row,
      input solver_release,
      input drain_done_valid,
      input drain_done_row,
      input owner
  );
endinterface
