// Job control between dof_csr and the units

interface dof_job_if (
    input logic clk,
    input logic rst_n
);
  import dof_pkg::*;

  // Job start and shadowed settings, stable from start until the next start
  logic                   start;
  job_t                   job;
  params_t                par;

  // Abort of the running job, held until the job completes
  logic                   abort;

  // Completion of the job's writes: the response of its last burst arrived
  logic                   writes_done;

  // Unit idle indications, used to complete an aborted job
  logic                   rdma_idle;
  logic                   tile_idle;
  logic                   tmem_idle;
  logic                   pyr_idle;
  logic                   grad_idle;
  logic                   warp_idle;
  logic                   lvl_idle;
  logic                   sor_idle;
  logic                   out_idle;
  logic                   wdma_idle;

  // Progress of the solver
  logic    [TILE_X_W-1:0] prog_tx;
  logic    [TILE_Y_W-1:0] prog_ty;
  logic    [         1:0] prog_level;
  logic    [         3:0] prog_pass;

  modport csr(
      output start,
      output job,
      output par,
      output abort,
      input writes_done,
      input rdma_idle,
      input tile_idle,
      input tmem_idle,
      input pyr_idle,
      input grad_idle,
      input warp_idle,
      input lvl_idle,
      input sor_idle,
      input out_idle,
      input wdma_idle,
      input prog_tx,
      input prog_ty,
      input prog_level,
      input prog_pass
  );
  modport rdma(input start, input job, input par, input abort, output rdma_idle);
  modport tile(input start, input job, input par, input abort, output tile_idle);
  modport tmem(input start, input job, input par, input abort, output tmem_idle);
  modport pyr(input start, input job, input par, input abort, output pyr_idle);
  modport warp(input start, input job, input par, input abort, output warp_idle);
  modport grad(input start, input job, input par, input abort, output grad_idle);
  modport sor(input start, input job, input par, input abort, output sor_idle);
  modport out(input start, input job, input par, input abort, output out_idle);
  modport wdma(
      input start,
      input job,
      input par,
      input abort,
      output wdma_idle,
      output writes_done
  );
  modport lvl(
      input start,
      input job,
      input par,
      input abort,
      output lvl_idle,
      output prog_tx,
      output prog_ty,
      output prog_level,
      output prog_pass
  );
endinterface
