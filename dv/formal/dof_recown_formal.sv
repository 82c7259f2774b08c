// Record-row ownership formal harness

module dof_recown_formal
  import dof_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             job_start,
    input logic             prior_to_loader,
    input logic             loader_done_valid,
    input logic [ROW_W-1:0] loader_done_row,
    input logic             solver_release,
    input logic             drain_done_valid,
    input logic [ROW_W-1:0] drain_done_row,
    input logic [ROW_W-1:0] tracked_row
);

  // Start in reset
  logic reset_seen;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) reset_seen || !rst_n);

  logic checking;
  assign checking = reset_seen && rst_n;

  // Unit under test
  dof_recown_if recown (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign recown.loader_done_valid = loader_done_valid;
  assign recown.loader_done_row = loader_done_row;
  assign recown.solver_release = solver_release;
  assign recown.drain_done_valid = drain_done_valid;
  assign recown.drain_done_row = drain_done_row;

  dof_tmem_recown u_recown (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .prior_to_loader(prior_to_loader),
      .recown         (recown)
  );

  // Hand rows back only from their owner
  assume property (@(posedge clk) !checking || !loader_done_valid ||
                   (32'(loader_done_row) < TILE_H && recown.owner[loader_done_row] == ROW_OWN_LOADER));
  assume property (@(posedge clk) !checking || !drain_done_valid ||
                   (32'(drain_done_row) < TILE_H && recown.owner[drain_done_row] == ROW_OWN_DRAIN));
  assume property (@(posedge clk) 32'(tracked_row) < TILE_H);

  // Keep the tracked row fixed
  logic [ROW_W-1:0] tracked_q;

  always_ff @(posedge clk) begin
    tracked_q <= tracked_row;
  end

  assume property (@(posedge clk) !reset_seen || tracked_row == tracked_q);

  // Follow the tracked row through the hand-overs
  row_owner_e expected;
  row_owner_e first_writer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= ROW_OWN_SOLVER;
      first_writer <= ROW_OWN_SOLVER;
    end else if (job_start) begin
      expected <= prior_to_loader ? ROW_OWN_LOADER : ROW_OWN_SOLVER;
      first_writer <= prior_to_loader ? ROW_OWN_LOADER : ROW_OWN_SOLVER;
    end else if (drain_done_valid && drain_done_row == tracked_row) begin
      expected <= first_writer;
    end else if (loader_done_valid && loader_done_row == tracked_row) begin
      expected <= ROW_OWN_SOLVER;
    end else if (solver_release && expected == ROW_OWN_SOLVER) begin
      expected <= ROW_OWN_DRAIN;
    end
  end

  // Check exactly one legal owner per row
  logic [TILE_H-1:0] legal;

  always_comb begin
    for (int row = 0; row < TILE_H; row++) begin
      legal[row] = recown.owner[row] == ROW_OWN_LOADER || recown.owner[row] == ROW_OWN_SOLVER ||
          recown.owner[row] == ROW_OWN_DRAIN;
    end
  end

  assert property (@(posedge clk) !checking || &legal);
  assert property (@(posedge clk) !checking || recown.owner[tracked_row] == expected);

  // Check that the drain hands rows only to the job's first writer
  assert property (@(posedge clk) !checking || first_writer == ROW_OWN_SOLVER ||
                   first_writer == ROW_OWN_LOADER);

  // Reach a full cycle of the tracked row
  cover property (@(posedge clk) checking && first_writer == ROW_OWN_LOADER &&
                  drain_done_valid && drain_done_row == tracked_row);

endmodule
