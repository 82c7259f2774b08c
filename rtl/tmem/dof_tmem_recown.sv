// Record-row ownership table

module dof_tmem_recown
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_start,
    input logic prior_to_loader,

    dof_recown_if.table_owner recown
);

  row_owner_e first_writer;
  row_owner_e first_writer_q;
  row_owner_e [TILE_H-1:0] owner_q;
  row_owner_e [TILE_H-1:0] owner_next;

  // Pick the first writer of a row
  // The choice is taken in the start cycle, when job and par are already valid, and held for
  // the drain's hand-backs of the job.
  assign first_writer = prior_to_loader ? ROW_OWN_LOADER : ROW_OWN_SOLVER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_writer_q <= ROW_OWN_SOLVER;
    end else if (job_start) begin
      first_writer_q <= first_writer;
    end
  end

  // Compute each row's next owner
  always_comb begin
    for (int row = 0; row < TILE_H; row++) begin
      owner_next[row] = owner_q[row];
      if (job_start) begin
        owner_next[row] = first_writer;
      end else begin
        if (recown.solver_release && owner_q[row] == ROW_OWN_SOLVER) begin
          owner_next[row] = ROW_OWN_DRAIN;
        end
        if (recown.loader_done_valid && 32'(recown.loader_done_row) == row) begin
          owner_next[row] = ROW_OWN_SOLVER;
        end
        if (recown.drain_done_valid && 32'(recown.drain_done_row) == row) begin
          owner_next[row] = first_writer_q;
        end
      end
    end
  end

  // Hold the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= {TILE_H{ROW_OWN_SOLVER}};
    end else begin
      owner_q <= owner_next;
    end
  end

  assign recown.owner = owner_q;

endmodule
