// Gate-level reset test of dof_grad

`timescale 1ns / 10ps

module dof_grad_gls_tb;
  import dof_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned CONTROLS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_ready;
  logic grad_valid;
  logic [$bits(grad_beat_t)-1:0] grad_data;
  logic [CONTROLS-1:0] failed;

  always #1.25 clk = ~clk;

  // Drive handshakes low and every payload to X
  dof_grad_flat u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (1'b0),
      .job_job    ({$bits(job_t) {1'bx}}),
      .job_par    ({$bits(params_t) {1'bx}}),
      .job_abort  (1'b0),
      .pass_start (1'b0),
      .pass_pass  ({$bits(pass_t) {1'bx}}),
      .pass_desc  ({$bits(tile_desc_t) {1'bx}}),
      .frame_valid(1'b0),
      .frame_ready(frame_ready),
      .frame_data ({$bits(frame_beat_t) {1'bx}}),
      .grad_valid (grad_valid),
      .grad_ready (1'b1),
      .grad_data  (grad_data)
  );

  // Watch the control outputs
  dof_gls_watch #(
      .NAME("frame_ready")
  ) u_frame_ready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (frame_ready),
      .failed(failed[0])
  );
  dof_gls_watch #(
      .NAME("grad_valid")
  ) u_grad_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (grad_valid),
      .failed(failed[1])
  );

  // Reset from X and count the results
  initial begin
    int unsigned failures;
    $display("gls: dof_grad from X, reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    @(posedge clk);
    failures = 0;
    for (int index = 0; index < CONTROLS; index++) begin
      failures += failed[index];
    end
    $display("%0d passed, %0d failed", CONTROLS - failures, failures);
    $finish;
  end

endmodule
