// Gradient filter with flat ports

module dof_grad_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    job_start,
    input job_t    job_job,
    input params_t job_par,
    input logic    job_abort,
    output logic   job_grad_idle,

    input logic       pass_start,
    input pass_t      pass_pass,
    input tile_desc_t pass_desc,

    input  logic        frame_valid,
    output logic        frame_ready,
    input  frame_beat_t frame_data,

    output logic       grad_valid,
    input  logic       grad_ready,
    output grad_beat_t grad_data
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
      .T(frame_beat_t)
  ) frame (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_grad_idle = job.grad_idle;
  assign pass.start = pass_start;
  assign pass.pass = pass_pass;
  assign pass.desc = pass_desc;
  assign frame.valid = frame_valid;
  assign frame.data = frame_data;
  assign frame_ready = frame.ready;
  assign grad_valid = grad.valid;
  assign grad_data = grad.data;
  assign grad.ready = grad_ready;

  dof_grad u_grad (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.grad),
      .pass (pass.unit),
      .frame(frame.dst),
      .grad (grad.src)
  );

endmodule
