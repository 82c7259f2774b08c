// Read DMA with flat ports

module dof_rdma_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_rdma_idle,

    input  logic    cmd_valid,
    output logic    cmd_ready,
    input  rd_cmd_t cmd_data,

    output logic     beat_valid,
    input  logic     beat_ready,
    output rd_beat_t beat_data,

    input  logic    check_cmd_valid,
    output logic    check_cmd_ready,
    input  rd_cmd_t check_cmd_data,

    output logic     check_beat_valid,
    input  logic     check_beat_ready,
    output rd_beat_t check_beat_data,

    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_cmd_t)
  ) cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_beat_t)
  ) beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_cmd_t)
  ) check_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_beat_t)
  ) check_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_rdma_idle = job.rdma_idle;
  assign cmd.valid = cmd_valid;
  assign cmd.data = cmd_data;
  assign cmd_ready = cmd.ready;
  assign beat_valid = beat.valid;
  assign beat_data = beat.data;
  assign beat.ready = beat_ready;
  assign check_cmd.valid = check_cmd_valid;
  assign check_cmd.data = check_cmd_data;
  assign check_cmd_ready = check_cmd.ready;
  assign check_beat_valid = check_beat.valid;
  assign check_beat_data = check_beat.data;
  assign check_beat.ready = check_beat_ready;

  dof_rdma u_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job.rdma),
      .cmd          (cmd.dst),
      .beat         (beat.src),
      .check_cmd    (check_cmd.dst),
      .check_beat   (check_beat.src),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

endmodule
