// Register block with flat ports

module dof_csr_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic                   job_start,
    output job_t                   job_job,
    output params_t                job_par,
    output logic                   job_abort,
    input  logic                   job_writes_done,
    input  logic    [         9:0] job_idle,
    input  logic    [TILE_X_W-1:0] job_prog_tx,
    input  logic    [TILE_Y_W-1:0] job_prog_ty,
    input  logic    [         1:0] job_prog_level,
    input  logic    [         3:0] job_prog_pass,

    input  logic       tile_event_valid,
    output logic       tile_event_ready,
    input  err_event_t tile_event_data,
    input  logic       wdma_event_valid,
    output logic       wdma_event_ready,
    input  err_event_t wdma_event_data,
    input  logic       check_event_valid,
    output logic       check_event_ready,
    input  err_event_t check_event_data,

    output logic irq
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) tile_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) wdma_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) check_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job_start = job.start;
  assign job_job = job.job;
  assign job_par = job.par;
  assign job_abort = job.abort;
  assign job.writes_done = job_writes_done;
  assign job.rdma_idle = job_idle[0];
  assign job.tile_idle = job_idle[1];
  assign job.tmem_idle = job_idle[2];
  assign job.pyr_idle = job_idle[3];
  assign job.warp_idle = job_idle[4];
  assign job.lvl_idle = job_idle[5];
  assign job.sor_idle = job_idle[6];
  assign job.out_idle = job_idle[7];
  assign job.wdma_idle = job_idle[8];
  assign job.grad_idle = job_idle[9];
  assign job.prog_tx = job_prog_tx;
  assign job.prog_ty = job_prog_ty;
  assign job.prog_level = job_prog_level;
  assign job.prog_pass = job_prog_pass;
  assign tile_event.valid = tile_event_valid;
  assign tile_event.data = tile_event_data;
  assign tile_event_ready = tile_event.ready;
  assign wdma_event.valid = wdma_event_valid;
  assign wdma_event.data = wdma_event_data;
  assign wdma_event_ready = wdma_event.ready;
  assign check_event.valid = check_event_valid;
  assign check_event.data = check_event_data;
  assign check_event_ready = check_event.ready;

  dof_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .job           (job.csr),
      .tile_event    (tile_event.dst),
      .wdma_event    (wdma_event.dst),
      .check_event   (check_event.dst),
      .irq           (irq)
  );

endmodule
