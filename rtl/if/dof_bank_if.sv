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

  // Solver returns the coarsest flow array after the upsampler's last read of it, so the loader
  // may write the next tile's prior there
  logic       prior_release;

  modport loader(
      output valid,
      output desc,
      input ready,
      input release_valid,
      input release_bank,
      input prior_release
  );
  modport solver(
      input valid,
      input desc,
      output ready,
      output release_valid,
      output release_bank,
      output prior_release
  );
  modport mon(
      input valid,
      input desc,
      input ready,
      input release_valid,
      input release_bank,
      input prior_release
  );
endinterface
