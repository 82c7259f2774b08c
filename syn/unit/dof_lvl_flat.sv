// Level and pass scheduler with flat ports

module dof_lvl_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   job_start,
    input  job_t                   job_job,
    input  params_t                job_par,
    input  logic                   job_abort,
    output logic                   job_lvl_idle,
    output logic    [TILE_X_W-1:0] job_prog_tx,
    output logic    [TILE_Y_W-1:0] job_prog_ty,
    output logic    [         1:0] job_prog_level,
    output logic    [         3:0] job_prog_pass,

    input  logic       bank_valid,
    output logic       bank_ready,
    input  tile_desc_t bank_desc,
    output logic       bank_release_valid,
    output logic       bank_release_bank,
    output logic       bank_prior_release,

    output logic                   pass_start,
    output pass_t                  pass_pass,
    output tile_desc_t             pass_desc,
    input  logic                   pass_sum_valid,
    input  logic       [SUM_W-1:0] pass_sum3,
    input  logic       [SUM_W-1:0] pass_sum7,
    input  logic                   pass_sat_any,
    input  logic                   pass_sink_done,
    input  logic                   pass_coarse_done,
    input  logic                   pass_meas_valid,
    input  logic       [SUM_W-1:0] pass_meas_sum,

    output logic                  rec_source_req_valid,
    input  logic                  rec_source_req_ready,
    output logic                  rec_source_req_we,
    output logic [REC_ADDR_W-1:0] rec_source_req_addr,
    output logic [REC_WORD_W-1:0] rec_source_req_wdata,
    input  logic                  rec_source_rsp_valid,
    input  logic [REC_WORD_W-1:0] rec_source_rsp_rdata,

    output logic                                   coarse_rd_req_valid,
    input  logic                                   coarse_rd_req_ready,
    output logic                                   coarse_rd_req_we,
    output logic [               CFLOW_ADDR_W-1:0] coarse_rd_req_addr,
    output logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] coarse_rd_req_wdata,
    input  logic                                   coarse_rd_rsp_valid,
    input  logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] coarse_rd_rsp_rdata,

    output logic       flow_valid,
    input  logic       flow_ready,
    output flow_beat_t flow_data,

    output logic       prop_valid,
    input  logic       prop_ready,
    output flow_beat_t prop_data,

    output logic                    recown_solver_release,
    input  row_owner_e [TILE_H-1:0] recown_owner,

    output logic       drain_desc_valid,
    input  logic       drain_desc_ready,
    output tile_desc_t drain_desc_data
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_bank_if bank (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_source (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(CFLOW_ADDR_W),
      .DW(CFLOW_WORD_PX * $bits(flow_t))
  ) coarse_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(flow_beat_t)
  ) flow (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(flow_beat_t)
  ) prop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_recown_if recown (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(tile_desc_t)
  ) drain_desc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_lvl_idle = job.lvl_idle;
  assign job_prog_tx = job.prog_tx;
  assign job_prog_ty = job.prog_ty;
  assign job_prog_level = job.prog_level;
  assign job_prog_pass = job.prog_pass;
  assign bank.valid = bank_valid;
  assign bank.desc = bank_desc;
  assign bank_ready = bank.ready;
  assign bank_release_valid = bank.release_valid;
  assign bank_release_bank = bank.release_bank;
  assign bank_prior_release = bank.prior_release;
  assign pass_start = pass.start;
  assign pass_pass = pass.pass;
  assign pass_desc = pass.desc;
  assign pass.sum_valid = pass_sum_valid;
  assign pass.sum3 = pass_sum3;
  assign pass.sum7 = pass_sum7;
  assign pass.sat_any = pass_sat_any;
  assign pass.sink_done = pass_sink_done;
  assign pass.coarse_done = pass_coarse_done;
  assign pass.meas_valid = pass_meas_valid;
  assign pass.meas_sum = pass_meas_sum;
  assign rec_source_req_valid = rec_source.req_valid;
  assign rec_source_req_we = rec_source.req_we;
  assign rec_source_req_addr = rec_source.req_addr;
  assign rec_source_req_wdata = rec_source.req_wdata;
  assign rec_source.req_ready = rec_source_req_ready;
  assign rec_source.rsp_valid = rec_source_rsp_valid;
  assign rec_source.rsp_rdata = rec_source_rsp_rdata;
  assign coarse_rd_req_valid = coarse_rd.req_valid;
  assign coarse_rd_req_we = coarse_rd.req_we;
  assign coarse_rd_req_addr = coarse_rd.req_addr;
  assign coarse_rd_req_wdata = coarse_rd.req_wdata;
  assign coarse_rd.req_ready = coarse_rd_req_ready;
  assign coarse_rd.rsp_valid = coarse_rd_rsp_valid;
  assign coarse_rd.rsp_rdata = coarse_rd_rsp_rdata;
  assign flow_valid = flow.valid;
  assign flow_data = flow.data;
  assign flow.ready = flow_ready;
  assign prop_valid = prop.valid;
  assign prop_data = prop.data;
  assign prop.ready = prop_ready;
  assign recown_solver_release = recown.solver_release;
  assign recown.owner = recown_owner;
  assign drain_desc_valid = drain_desc.valid;
  assign drain_desc_data = drain_desc.data;
  assign drain_desc.ready = drain_desc_ready;

  dof_lvl u_lvl (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job.lvl),
      .bank      (bank.solver),
      .pass      (pass.ctrl),
      .rec_source(rec_source.client),
      .coarse_rd (coarse_rd.client),
      .flow      (flow.src),
      .prop      (prop.src),
      .recown    (recown.solver),
      .drain_desc(drain_desc.src)
  );

endmodule
