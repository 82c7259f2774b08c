// Tile bank hand-over from the loader to the solver

interface dof_bank_if (
    input logic clk,
    input logic rst_n
);
  import dof_pkg::*;

  // Loaded bank offered with its descriptor; every read of the tile has completed
  logic       valid;
  logic       ready;
  tile_desc_t desc;

  // Solver returns a bank at the end of the tile's L0
  logic       release_valid;
  logic       release_bank;

  modport loader(output valid, output desc, input ready, input release_valid, input release_bank);
  modport solver(input valid, input desc, output ready, output release_valid, output release_bank);
endinterface
