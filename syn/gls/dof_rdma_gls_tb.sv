// Gate-level reset test of dof_rdma

`timescale 1ns / 10ps

module dof_rdma_gls_tb;
  import dof_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned CONTROLS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_rdma_idle;
  logic cmd_ready;
  logic beat_valid;
  logic [$bits(rd_beat_t)-1:0] beat_data;
  logic check_cmd_ready;
  logic check_beat_valid;
  logic [$bits(rd_beat_t)-1:0] check_beat_data;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [CONTROLS-1:0] failed;

  always #1.25 clk = ~clk;

  // Drive handshakes low and every payload to X
  dof_rdma_flat u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (1'b0),
      .job_job         ({$bits(job_t) {1'bx}}),
      .job_par         ({$bits(params_t) {1'bx}}),
      .job_abort       (1'b0),
      .job_rdma_idle   (job_rdma_idle),
      .cmd_valid       (1'b0),
      .cmd_ready       (cmd_ready),
      .cmd_data        ({$bits(rd_cmd_t) {1'bx}}),
      .beat_valid      (beat_valid),
      .beat_ready      (1'b1),
      .beat_data       (beat_data),
      .check_cmd_valid (1'b0),
      .check_cmd_ready (check_cmd_ready),
      .check_cmd_data  ({$bits(rd_cmd_t) {1'bx}}),
      .check_beat_valid(check_beat_valid),
      .check_beat_ready(1'b1),
      .check_beat_data (check_beat_data),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (1'b1),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_rvalid    (1'b0),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       ({AXI_ID_W{1'bx}}),
      .m_axi_rdata     ({AXI_DATA_W{1'bx}}),
      .m_axi_rresp     (2'bxx),
      .m_axi_rlast     (1'bx)
  );

  // Watch the control outputs
  dof_gls_watch #(
      .NAME("cmd_ready")
  ) u_cmd_ready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (cmd_ready),
      .failed(failed[0])
  );
  dof_gls_watch #(
      .NAME("beat_valid")
  ) u_beat_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (beat_valid),
      .failed(failed[1])
  );
  dof_gls_watch #(
      .NAME("m_axi_arvalid")
  ) u_arvalid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_arvalid),
      .failed(failed[2])
  );
  dof_gls_watch #(
      .NAME("m_axi_rready")
  ) u_rready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_rready),
      .failed(failed[3])
  );
  dof_gls_watch #(
      .NAME("check_cmd_ready")
  ) u_check_cmd_ready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (check_cmd_ready),
      .failed(failed[5])
  );
  dof_gls_watch #(
      .NAME("check_beat_valid")
  ) u_check_beat_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (check_beat_valid),
      .failed(failed[6])
  );
  dof_gls_watch #(
      .NAME("job_rdma_idle"),
      .RESET_LOW(1'b0)
  ) u_idle (
      .clk   (clk),
      .rst_n (rst_n),
      .value (job_rdma_idle),
      .failed(failed[4])
  );

  // Reset from X and count the results
  initial begin
    int unsigned failures;
    $display("gls: dof_rdma from X, reset for %0d cycles", RESET_CYCLES);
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
