// Coarsest flow array ownership checker

module dof_cown_chk
  import dof_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_start,
    input logic                    job_abort,
    input logic [             1:0] levels,
    input logic                    prior_en,
    input logic                    bank_valid,
    input logic                    bank_ready,
    input logic                    prior_release,
    input logic                    prior_wr_valid,
    input logic                    prior_wr_ready,
    input logic                    prior_wr_we,
    input logic [CFLOW_ADDR_W-1:0] prior_wr_addr,
    input logic                    pass_start,
    input logic [             1:0] pass_level,
    input logic                    pass_warp
);

  // Decode the job
  logic       multi_level;
  logic [1:0] coarsest;
  logic       coarsest_l2;

  assign multi_level = levels > 2'd1;
  assign coarsest    = levels - 2'd1;
  assign coarsest_l2 = coarsest == 2'd2;

  // Classify the events
  logic take;
  logic prior_write;
  logic array_pass;
  logic address_in_array;

  assign take = bank_valid && bank_ready;
  assign prior_write = prior_wr_valid && prior_wr_ready && prior_wr_we;
  assign array_pass = pass_start && multi_level &&
      (pass_level == coarsest || (pass_level + 2'd1 == coarsest && pass_warp));
  assign address_in_array = coarsest_l2 ? prior_wr_addr >= CFLOW_ADDR_W'(CFLOW_L2_BASE) :
      prior_wr_addr < CFLOW_ADDR_W'(CFLOW_L2_BASE);

  // Follow the owner
  // The loader owns the array from job start, the solver from each bank take to the tile's
  // prior_release. An abort ends the rules until the next job starts, because the solver then
  // drops its tile without a release.
  logic solver_owns;
  logic aborted;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      solver_owns <= 1'b0;
      aborted <= 1'b0;
    end else begin
      if (job_abort) begin
        aborted <= 1'b1;
      end
      if (take && multi_level) begin
        solver_owns <= 1'b1;
      end else if (prior_release) begin
        solver_owns <= 1'b0;
      end
    end
  end

  logic checking;
  assign checking = rst_n && !job_start && !job_abort && !aborted;

  // Invariants in single-expression form
  // Prior writes only into the coarsest array of a multi-level job with a prior, while the
  // loader owns it. An offered bank already carries its tile's prior in the array, so the next
  // tile's prior waits for the take and the release after it.
  f_write_owner :
  assert property (@(posedge clk) !checking || !prior_write || (!solver_owns && !bank_valid));

  f_write_job :
  assert property (@(posedge clk) !checking || !prior_write ||
                   (multi_level && prior_en && address_in_array));

  // Releases only from the solver, so at most one per tile, and never on one-level jobs
  f_release_owner :
  assert property (@(posedge clk) !checking || !prior_release || (solver_owns && multi_level));

  // A take finds the previous tile's array released
  f_take_released :
  assert property (@(posedge clk) !checking || !take || !multi_level || !solver_owns ||
                   prior_release);

  // No pass reads the array once the tile has released it
  f_pass_owner :
  assert property (@(posedge clk) !checking || !array_pass || solver_owns);

`ifndef FORMAL
  // Invariants, concurrent form
  a_write_owner :
  assert property (@(posedge clk) disable iff (!checking) prior_write |-> !solver_owns && !bank_valid)
  else
    $error(
        "dof_cown: prior write at 0x%0h while the solver owns the array or a bank is offered",
        prior_wr_addr
    );

  a_write_job :
  assert property (@(posedge clk) disable iff (!checking)
                   prior_write |-> multi_level && prior_en && address_in_array)
  else
    $error(
        "dof_cown: prior write at 0x%0h on a job with %0d levels, prior %0d",
        prior_wr_addr,
        levels,
        prior_en
    );

  a_release_owner :
  assert property (@(posedge clk) disable iff (!checking)
                   prior_release |-> solver_owns && multi_level)
  else $error("dof_cown: prior_release while the loader owns the array");

  a_take_released :
  assert property (@(posedge clk) disable iff (!checking)
                   take && multi_level |-> !solver_owns || prior_release)
  else $error("dof_cown: bank taken before the previous tile released the array");

  a_pass_owner :
  assert property (@(posedge clk) disable iff (!checking) array_pass |-> solver_owns)
  else $error("dof_cown: level %0d pass reads the array after its release", pass_level);
`endif

endmodule
