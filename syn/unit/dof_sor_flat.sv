// SOR cascade with flat ports

module dof_sor_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_sor_idle,

    input  logic                   pass_start,
    input  pass_t                  pass_pass,
    input  tile_desc_t             pass_desc,
    output logic                   pass_sum_valid,
    output logic       [SUM_W-1:0] pass_sum3,
    output logic       [SUM_W-1:0] pass_sum7,
    output logic                   pass_sat_any,
    output logic                   pass_meas_valid,
    output logic       [SUM_W-1:0] pass_meas_sum,

    input  logic       grad_valid,
    output logic       grad_ready,
    input  grad_beat_t grad_data,

    input  logic       flow_valid,
    output logic       flow_ready,
    input  flow_beat_t flow_data,

    output logic      out_valid,
    input  logic      out_ready,
    output sor_beat_t out_data
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad (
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
      .T(sor_beat_t)
  ) out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_sor_idle = job.sor_idle;
  assign pass.start = pass_start;
  assign pass.pass = pass_pass;
  assign pass.desc = pass_desc;
  assign pass_sum_valid = pass.sum_valid;
  assign pass_sum3 = pass.sum3;
  assign pass_sum7 = pass.sum7;
  assign pass_sat_any = pass.sat_any;
  assign pass_meas_valid = pass.meas_valid;
  assign pass_meas_sum = pass.meas_sum;
  assign grad.valid = grad_valid;
  assign grad.data = grad_data;
  assign grad_ready = grad.ready;
  assign flow.valid = flow_valid;
  assign flow.data = flow_data;
  assign flow_ready = flow.ready;
  assign out_valid = out.valid;
  assign out_data = out.data;
  assign out.ready = out_ready;

  dof_sor u_sor (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.sor),
      .pass (pass.sor),
      .grad (grad.dst),
      .flow (flow.dst),
      .out  (out.src)
  );

endmodule
