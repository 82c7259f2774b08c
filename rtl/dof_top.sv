// Dandiya-OFE top level

module dof_top
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 manager, read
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
    input  logic                  m_axi_rlast,

    // AXI4 manager, write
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
    input  logic [           1:0] m_axi_bresp,

    // AXI4-Lite subordinate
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

    output logic irq
);

  // Handshake outputs of the units, held low at the ports while in reset
  logic m_axi_arvalid_unit;
  logic m_axi_rready_unit;
  logic m_axi_awvalid_unit;
  logic m_axi_wvalid_unit;
  logic m_axi_bready_unit;
  logic s_axil_awready_unit;
  logic s_axil_wready_unit;
  logic s_axil_bvalid_unit;
  logic s_axil_arready_unit;
  logic s_axil_rvalid_unit;
  logic irq_unit;

  // Unit boundaries
  dof_job_if job_bus (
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
  dof_stream_if #(
      .T(rd_cmd_t)
  ) rd_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_beat_t)
  ) rd_beat (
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
  dof_mem_port_if #(
      .AW(CFLOW_ADDR_W),
      .DW(CFLOW_WORD_PX * $bits(flow_t))
  ) coarse_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(CFLOW_ADDR_W),
      .DW(CFLOW_WORD_PX * $bits(flow_t))
  ) prior_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_loader (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_source (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_former (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_drain (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_bank_if bank (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_recown_if recown (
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
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad_fused (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad_stored (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(flow_beat_t)
  ) flow (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(sor_beat_t)
  ) sor_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(sor_beat_t)
  ) sor_fine (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(sor_beat_t)
  ) sor_coarse (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic planes_done;
  logic stored_pass;
  logic coarse_pass;
  dof_stream_if #(
      .T(tile_desc_t)
  ) drain_desc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_cmd_t)
  ) wr_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_beat_t)
  ) wr_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Registers, queue and interrupt
  dof_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready_unit),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready_unit),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid_unit),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready_unit),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid_unit),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .job           (job_bus.csr),
      .tile_event    (tile_event.dst),
      .wdma_event    (wdma_event.dst),
      .check_event   (check_event.dst),
      .irq           (irq_unit)
  );

  // Read DMA
  dof_rdma u_rdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job_bus.rdma),
      .cmd          (rd_cmd.dst),
      .beat         (rd_beat.src),
      .check_cmd    (check_cmd.dst),
      .check_beat   (check_beat.src),
      .m_axi_arvalid(m_axi_arvalid_unit),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready_unit),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Tiling and loading
  dof_tile u_tile (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job_bus.tile),
      .rd_cmd     (rd_cmd.src),
      .rd_beat    (rd_beat.dst),
      .frame_wr   (frame_wr.client),
      .rec_wr     (rec_loader.client),
      .prior_wr   (prior_wr.client),
      .planes_done(planes_done),
      .bank       (bank.loader),
      .recown     (recown.loader),
      .tile_event (tile_event.src)
  );

  // Pyramid of the loading tile
  dof_pyr u_pyr (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job_bus.pyr),
      .frame_wr   (frame_wr.mon),
      .coarse_wr  (coarse_wr.client),
      .planes_done(planes_done)
  );

  // Tile memory, frame reader and coarse arrays
  dof_tmem u_tmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job_bus.tmem),
      .frame_wr   (frame_wr.server),
      .coarse_wr  (coarse_wr.server),
      .rec_loader (rec_loader.server),
      .rec_source (rec_source.server),
      .rec_former (rec_former.server),
      .rec_drain  (rec_drain.server),
      .coarse_rd  (coarse_rd.server),
      .prior_wr   (prior_wr.server),
      .recown     (recown.table_owner),
      .pass       (pass.unit),
      .pass_coarse(pass.coarse),
      .words      (words.src),
      .sink       (sor_coarse.dst),
      .stored     (grad_stored.src)
  );

  // Level and pass scheduler with the flow source and upsampler
  dof_lvl u_lvl (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job_bus.lvl),
      .bank      (bank.solver),
      .pass      (pass.ctrl),
      .rec_source(rec_source.client),
      .coarse_rd (coarse_rd.client),
      .flow      (flow.src),
      .prop      (prop.src),
      .recown    (recown.solver),
      .drain_desc(drain_desc.src)
  );

  // Motion compensation
  dof_warp u_warp (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.warp),
      .pass (pass.unit),
      .words(words.dst),
      .prop (prop.dst),
      .frame(frame.src)
  );

  // Gradient filter
  dof_grad u_grad (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.grad),
      .pass (pass.unit),
      .frame(frame.dst),
      .grad (grad_fused.src)
  );

  // Gradient words of stored passes come from the gradient array
  assign stored_pass = pass.pass.kind == PASS_STORED;

  dof_stream_merge u_grad_merge (
      .sel(stored_pass),
      .in0(grad_fused.dst),
      .in1(grad_stored.dst),
      .out(grad.src)
  );

  // SOR cascade
  dof_sor u_sor (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.sor),
      .pass (pass.sor),
      .grad (grad.dst),
      .flow (flow.dst),
      .out  (sor_out.src)
  );

  // Stage 7 writes L0 through the record former and L1 and L2 into the coarse flow arrays
  assign coarse_pass = pass.pass.level != 2'd0;

  dof_stream_split u_sor_split (
      .sel (coarse_pass),
      .in  (sor_out.dst),
      .out0(sor_fine.src),
      .out1(sor_coarse.src)
  );

  // Record former, drain, check ring and statistics
  dof_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job_bus.out),
      .pass       (pass.sink),
      .sor        (sor_fine.dst),
      .rec_former (rec_former.client),
      .rec_drain  (rec_drain.client),
      .recown     (recown.drain),
      .drain_desc (drain_desc.dst),
      .wr_cmd     (wr_cmd.src),
      .wr_beat    (wr_beat.src),
      .check_cmd  (check_cmd.src),
      .check_beat (check_beat.dst),
      .check_event(check_event.src)
  );

  // Write DMA
  dof_wdma u_wdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job_bus.wdma),
      .cmd          (wr_cmd.dst),
      .beat         (wr_beat.dst),
      .wdma_event   (wdma_event.src),
      .m_axi_awvalid(m_axi_awvalid_unit),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid_unit),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready_unit),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // Quiet ports in reset
  // Registered outputs only clear at the first clock edge of a reset, so every handshake output is
  // also gated with rst_n; no port then offers or accepts a transfer while reset is asserted.
  assign m_axi_arvalid = m_axi_arvalid_unit && rst_n;
  assign m_axi_rready = m_axi_rready_unit && rst_n;
  assign m_axi_awvalid = m_axi_awvalid_unit && rst_n;
  assign m_axi_wvalid = m_axi_wvalid_unit && rst_n;
  assign m_axi_bready = m_axi_bready_unit && rst_n;
  assign s_axil_awready = s_axil_awready_unit && rst_n;
  assign s_axil_wready = s_axil_wready_unit && rst_n;
  assign s_axil_bvalid = s_axil_bvalid_unit && rst_n;
  assign s_axil_arready = s_axil_arready_unit && rst_n;
  assign s_axil_rvalid = s_axil_rvalid_unit && rst_n;
  assign irq = irq_unit && rst_n;

endmodule
