// Pyramid with flat ports

module dof_pyr_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_pyr_idle,

    input logic                        frame_wr_req_valid,
    input logic                        frame_wr_req_ready,
    input logic                        frame_wr_req_we,
    input logic [1+2+FRAME_ADDR_W-1:0] frame_wr_req_addr,
    input logic [    FRAME_WORD_W-1:0] frame_wr_req_wdata,
    input logic                        frame_wr_rsp_valid,
    input logic [    FRAME_WORD_W-1:0] frame_wr_rsp_rdata,

    output logic                         coarse_wr_req_valid,
    input  logic                         coarse_wr_req_ready,
    output logic                         coarse_wr_req_we,
    output logic [1+2+CFRAME_ADDR_W-1:0] coarse_wr_req_addr,
    output logic [    CFRAME_WORD_W-1:0] coarse_wr_req_wdata,
    input  logic                         coarse_wr_rsp_valid,
    input  logic [    CFRAME_WORD_W-1:0] coarse_wr_rsp_rdata,

    output logic planes_done
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(1 + 2 + FRAME_ADDR_W),
      .DW(FRAME_WORD_W)
  ) frame_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(1 + 2 + CFRAME_ADDR_W),
      .DW(CFRAME_WORD_W)
  ) coarse_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_pyr_idle = job.pyr_idle;
  assign frame_wr.req_valid = frame_wr_req_valid;
  assign frame_wr.req_ready = frame_wr_req_ready;
  assign frame_wr.req_we = frame_wr_req_we;
  assign frame_wr.req_addr = frame_wr_req_addr;
  assign frame_wr.req_wdata = frame_wr_req_wdata;
  assign frame_wr.rsp_valid = frame_wr_rsp_valid;
  assign frame_wr.rsp_rdata = frame_wr_rsp_rdata;
  assign coarse_wr_req_valid = coarse_wr.req_valid;
  assign coarse_wr_req_we = coarse_wr.req_we;
  assign coarse_wr_req_addr = coarse_wr.req_addr;
  assign coarse_wr_req_wdata = coarse_wr.req_wdata;
  assign coarse_wr.req_ready = coarse_wr_req_ready;
  assign coarse_wr.rsp_valid = coarse_wr_rsp_valid;
  assign coarse_wr.rsp_rdata = coarse_wr_rsp_rdata;

  dof_pyr u_pyr (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.pyr),
      .frame_wr   (frame_wr.mon),
      .coarse_wr  (coarse_wr.client),
      .planes_done(planes_done)
  );

endmodule
