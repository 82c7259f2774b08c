// Warp with flat ports

module dof_warp_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_warp_idle,

    input logic       pass_start,
    input pass_t      pass_pass,
    input tile_desc_t pass_desc,

    input  logic        words_valid,
    output logic        words_ready,
    input  frame_word_t words_data,

    input  logic       prop_valid,
    output logic       prop_ready,
    input  flow_beat_t prop_data,

    output logic        frame_valid,
    input  logic        frame_ready,
    output frame_beat_t frame_data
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
      .T(frame_word_t)
  ) words (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(flow_beat_t)
  ) prop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(frame_beat_t)
  ) frame (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_warp_idle = job.warp_idle;
  assign pass.start = pass_start;
  assign pass.pass = pass_pass;
  assign pass.desc = pass_desc;
  assign words.valid = words_valid;
  assign words.data = words_data;
  assign words_ready = words.ready;
  assign prop.valid = prop_valid;
  assign prop.data = prop_data;
  assign prop_ready = prop.ready;
  assign frame_valid = frame.valid;
  assign frame_data = frame.data;
  assign frame.ready = frame_ready;

  dof_warp u_warp (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.warp),
      .pass (pass.unit),
      .words(words.dst),
      .prop (prop.dst),
      .frame(frame.src)
  );

endmodule
