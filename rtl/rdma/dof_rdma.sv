// Read DMA

module dof_rdma
  import dof_pkg::*;
  import dof_rdma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.rdma   job,
    dof_stream_if.dst cmd,
    dof_stream_if.src beat,
    dof_stream_if.dst check_cmd,
    dof_stream_if.src check_beat,

    // AXI4 read channels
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

  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);

  logic                          abort;
  rd_cmd_t                       cmd_data;
  rd_beat_t                      beat_data;
  rd_cmd_t                       check_cmd_data;
  rd_beat_t                      check_beat_data;
  logic                          cmd_take;

  // Burst issue
  logic                          burst_load;
  logic      [  BURST_LEN_W-1:0] burst_len_m1;
  logic      [  BURST_LEN_W-1:0] ar_len;
  logic                          tag_space;

  // Row descriptors
  logic                          row_push;
  row_desc_t                     row_push_desc;
  logic                          row_space;
  logic                          row_valid;
  row_desc_t                     row_desc;
  logic                          row_pop;

  // Data buffer
  logic                          buffer_we;
  logic      [BUFFER_ADDR_W-1:0] buffer_waddr;
  logic      [     AXI_DATA_W:0] buffer_wdata;
  logic                          buffer_re;
  logic      [BUFFER_ADDR_W-1:0] buffer_raddr;
  logic      [     AXI_DATA_W:0] buffer_rdata;

  // Idle tracking
  logic                          burst_idle;
  logic                          tag_idle;
  logic                          align_idle;
  logic                          unused_inputs;

  // Check the buffer size
  // The buffer pointers wrap by overflow, and a full burst must fit.
  if ((BUFFER_DEPTH & (BUFFER_DEPTH - 1)) != 0 || BUFFER_DEPTH < AXI_MAX_BEATS) begin : g_depth_error
    $error("dof_rdma: BUFFER_DEPTH %0d is not a power of two of at least 16", BUFFER_DEPTH);
  end

  assign abort = job.abort;
  assign cmd_data = cmd.data;
  assign beat.data = beat_data;
  assign check_cmd_data = check_cmd.data;
  assign check_beat.data = check_beat_data;
  assign unused_inputs = ^{m_axi_rid, m_axi_rlast};

  // Generate bursts
  dof_rdma_burst #(
      .DEPTH(BUFFER_DEPTH)
  ) u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .loader_cmd_valid(cmd.valid),
      .loader_cmd_ready(cmd.ready),
      .loader_cmd_data (cmd_data),
      .check_cmd_valid (check_cmd.valid),
      .check_cmd_ready (check_cmd.ready),
      .check_cmd_data  (check_cmd_data),
      .ar_valid        (m_axi_arvalid),
      .ar_ready        (m_axi_arready),
      .ar_addr         (m_axi_araddr),
      .ar_len          (ar_len),
      .burst_load      (burst_load),
      .burst_len_m1    (burst_len_m1),
      .tag_space       (tag_space),
      .row_push        (row_push),
      .row_desc        (row_push_desc),
      .row_space       (row_space),
      .slot_release    (buffer_re),
      .idle            (burst_idle)
  );

  // Drive fixed address fields
  assign m_axi_arid = '0;
  assign m_axi_arlen = AXI_LEN_W'(ar_len);
  assign m_axi_arsize = AXI_SIZE_16B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_DEFAULT;
  assign m_axi_arprot = 3'b000;

  // Match read data to bursts and rows
  dof_rdma_tag #(
      .DEPTH(BUFFER_DEPTH)
  ) u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_load   (burst_load),
      .burst_len_m1 (burst_len_m1),
      .tag_space    (tag_space),
      .row_push     (row_push),
      .row_push_desc(row_push_desc),
      .row_space    (row_space),
      .row_valid    (row_valid),
      .row_desc     (row_desc),
      .row_pop      (row_pop),
      .r_valid      (m_axi_rvalid),
      .r_ready      (m_axi_rready),
      .r_data       (m_axi_rdata),
      .r_resp       (m_axi_rresp),
      .buffer_we    (buffer_we),
      .buffer_waddr (buffer_waddr),
      .buffer_wdata (buffer_wdata),
      .idle         (tag_idle)
  );

  // Buffer read data
  dof_rf_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(AXI_DATA_W + 1)
  ) u_buffer (
      .clk  (clk),
      .we   (buffer_we),
      .waddr(buffer_waddr),
      .wdata(buffer_wdata),
      .re   (buffer_re),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata)
  );

  // Realign rows
  dof_rdma_align #(
      .DEPTH(BUFFER_DEPTH)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .beat_written(buffer_we),
      .buffer_re   (buffer_re),
      .buffer_raddr(buffer_raddr),
      .buffer_rdata(buffer_rdata),
      .row_valid   (row_valid),
      .row_desc    (row_desc),
      .row_pop     (row_pop),
      .beat_valid  (beat.valid),
      .beat_ready  (beat.ready),
      .beat_data   (beat_data),
      .check_valid (check_beat.valid),
      .check_ready (check_beat.ready),
      .check_data  (check_beat_data),
      .idle        (align_idle)
  );

  // Report idle
  // A command taken now makes the unit busy next cycle, so it clears idle at once.
  assign cmd_take = !abort && ((cmd.valid && cmd.ready) || (check_cmd.valid && check_cmd.ready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.rdma_idle <= 1'b1;
    end else begin
      job.rdma_idle <= burst_idle && tag_idle && align_idle && !cmd_take;
    end
  end

endmodule
