// Write DMA with flat ports

module dof_wdma_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_wdma_idle,
    output logic    job_writes_done,

    input  logic    cmd_valid,
    output logic    cmd_ready,
    input  wr_cmd_t cmd_data,

    input  logic     beat_valid,
    output logic     beat_ready,
    input  wr_beat_t beat_data,

    output logic       event_valid,
    input  logic       event_ready,
    output err_event_t event_data,

    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_cmd_t)
  ) cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_beat_t)
  ) beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) wdma_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_wdma_idle = job.wdma_idle;
  assign job_writes_done = job.writes_done;
  assign cmd.valid = cmd_valid;
  assign cmd.data = cmd_data;
  assign cmd_ready = cmd.ready;
  assign beat.valid = beat_valid;
  assign beat.data = beat_data;
  assign beat_ready = beat.ready;
  assign event_valid = wdma_event.valid;
  assign event_data = wdma_event.data;
  assign wdma_event.ready = event_ready;

  dof_wdma u_wdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job.wdma),
      .cmd          (cmd.dst),
      .beat         (beat.dst),
      .wdma_event   (wdma_event.src),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
