// Bilinear motion compensation of t-1 and t+1

module dof_warp
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.warp  job,
    dof_pass_if.unit pass,

    dof_stream_if.dst words,
    dof_stream_if.dst prop,
    dof_stream_if.src frame
);

  logic warp_start;
  logic warp_q;
  logic [1:0] level;

  logic plain_word_ready;
  logic plain_valid;
  frame_beat_t plain_data;
  logic plain_busy;

  logic path_word_ready;
  logic path_valid;
  frame_beat_t path_data;
  logic path_busy;

  // Choose the path at pass start
  assign level = pass.pass.level;
  assign warp_start = pass.start && pass.pass.warp && pass.pass.kind == PASS_FUSED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warp_q <= 1'b0;
    end else if (pass.start) begin
      warp_q <= warp_start;
    end
  end

  // Split words without compensation
  dof_warp_plain u_plain (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (job.abort),
      .word_valid(words.valid && !warp_q),
      .word_ready(plain_word_ready),
      .word_data (words.data),
      .beat_valid(plain_valid),
      .beat_ready(frame.ready && !warp_q),
      .beat_data (plain_data),
      .busy      (plain_busy)
  );

  // Compensate on warp passes
  dof_warp_path u_path (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (job.abort),
      .start     (warp_start && !job.abort),
      .level     (level),
      .row_first (pass.desc.row_first[level]),
      .row_last  (pass.desc.row_last[level]),
      .col_first (pass.desc.col_first[level]),
      .col_last  (pass.desc.col_last[level]),
      .word_valid(words.valid && warp_q),
      .word_ready(path_word_ready),
      .word_data (words.data),
      .prop_valid(prop.valid),
      .prop_ready(prop.ready),
      .prop_data (prop.data),
      .beat_valid(path_valid),
      .beat_ready(frame.ready && warp_q),
      .beat_data (path_data),
      .busy      (path_busy)
  );

  assign words.ready = warp_q ? path_word_ready : plain_word_ready;
  assign frame.valid = warp_q ? path_valid : plain_valid;
  assign frame.data = warp_q ? path_data : plain_data;

  assign job.warp_idle = !plain_busy && !path_busy;

  logic unused_job;
  assign unused_job = ^{job.start, job.job, job.par};

endmodule
