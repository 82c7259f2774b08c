// Bank owners at job start formal harness

module dof_tile_start_formal
  import dof_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axil_awvalid,
    input logic       [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                         s_axil_wvalid,
    input logic       [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic       [            3:0] s_axil_wstrb,
    input logic                         s_axil_bready,
    input logic                         s_axil_arvalid,
    input logic       [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                         s_axil_rready,
    input logic                         other_idle,
    input logic                         tile_other_idle,
    input logic                         writes_done,
    input logic                         csr_event_valid,
    input err_event_t                   csr_event_data,
    input job_t                         job_settings,
    input params_t                      par_settings,
    input logic                         mask_en,
    input logic                         prior_load,
    input logic                         prior_owned,
    input logic                         planes_ok,
    input logic       [      DIM_W-1:0] width,
    input logic       [      DIM_W-1:0] height,
    input logic                         cmd_ready,
    input logic                         event_ready,
    input logic                         frames_done,
    input logic                         prior_done,
    input logic                         tile_err,
    input row_owner_e [     TILE_H-1:0] row_owner,
    input logic                         sum_valid,
    input logic       [      SUM_W-1:0] sum3,
    input logic       [      SUM_W-1:0] sum7,
    input logic                         sat_any,
    input logic                         sink_done,
    input logic                         coarse_done,
    input logic                         meas_valid,
    input logic       [      SUM_W-1:0] meas_sum,
    input logic                         drain_ready
);

  // Start in reset
  logic reset_seen;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) reset_seen || !rst_n);

  logic checking;
  assign checking = reset_seen && rst_n;

  // Interfaces
  // dof_csr drives job. The loader and the scheduler see its start and abort through unit_job,
  // with free settings in place of the shadow registers.
  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_job_if unit_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_bank_if bank (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_recown_if recown (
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
      .T(err_event_t)
  ) tile_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) csr_tile_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) csr_wdma_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) csr_check_event (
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
      .AW(CFLOW_ADDR_W),
      .DW(CFLOW_WORD_PX * $bits(flow_t))
  ) coarse_rd (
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
      .T(flow_beat_t)
  ) prop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(tile_desc_t)
  ) drain_desc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Register block
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  dof_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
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
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .job           (job),
      .tile_event    (csr_tile_event),
      .wdma_event    (csr_wdma_event),
      .check_event   (csr_check_event),
      .irq           (irq)
  );

  // Report idle from the scheduler and the loader sequencer
  // The other units and the rest of dof_tile are free, and so is the end of the writes.
  logic start;
  logic abort;
  logic seq_busy;

  assign job.lvl_idle = unit_job.lvl_idle;
  assign job.prog_tx = unit_job.prog_tx;
  assign job.prog_ty = unit_job.prog_ty;
  assign job.prog_level = unit_job.prog_level;
  assign job.prog_pass = unit_job.prog_pass;
  assign job.tile_idle = !seq_busy && tile_other_idle;
  assign job.rdma_idle = other_idle;
  assign job.tmem_idle = other_idle;
  assign job.pyr_idle = other_idle;
  assign job.warp_idle = other_idle;
  assign job.grad_idle = other_idle;
  assign job.sor_idle = other_idle;
  assign job.out_idle = other_idle;
  assign job.wdma_idle = other_idle;
  assign job.writes_done = writes_done;

  assign csr_tile_event.valid = csr_event_valid;
  assign csr_tile_event.data = csr_event_data;
  assign csr_wdma_event.valid = csr_event_valid;
  assign csr_wdma_event.data = csr_event_data;
  assign csr_check_event.valid = csr_event_valid;
  assign csr_check_event.data = csr_event_data;

  assign start = job.start;
  assign abort = job.abort;
  assign unit_job.start = start;
  assign unit_job.abort = abort;
  assign unit_job.job = job_settings;
  assign unit_job.par = par_settings;

  assign rd_cmd.ready = cmd_ready;
  assign tile_event.ready = event_ready;

  assign pass.sum_valid = sum_valid;
  assign pass.sum3 = sum3;
  assign pass.sum7 = sum7;
  assign pass.sat_any = sat_any;
  assign pass.sink_done = sink_done;
  assign pass.coarse_done = coarse_done;
  assign pass.meas_valid = meas_valid;
  assign pass.meas_sum = meas_sum;

  assign recown.owner = row_owner;
  assign drain_desc.ready = drain_ready;

  // Tie off the flow source
  // The script makes the source's idle output a cut point, so nothing the source sees here can
  // reach the proof.
  assign rec_source.req_ready = 1'b1;
  assign rec_source.rsp_valid = 1'b0;
  assign rec_source.rsp_rdata = '0;
  assign coarse_rd.req_ready = 1'b1;
  assign coarse_rd.rsp_valid = 1'b0;
  assign coarse_rd.rsp_rdata = '0;
  assign flow.ready = 1'b1;
  assign prop.ready = 1'b1;

  // Loader sequencer
  logic tile_begin;
  logic tile_bank;
  logic tile_left_pad;
  logic [COL_W-1:0] tile_col_last;

  dof_tile_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .abort        (abort),
      .tag          ('0),
      .prev_base    ('0),
      .cur_base     ('0),
      .next_base    ('0),
      .mask_base    ('0),
      .prior_base   ('0),
      .mask_en      (mask_en),
      .prior_load   (prior_load),
      .prior_shift  (par_settings.levels - 2'd1),
      .prior_owned  (prior_owned),
      .planes_ok    (planes_ok),
      .width        (width),
      .height       (height),
      .depth12      (1'b0),
      .frame_stride ('0),
      .mask_stride  ('0),
      .flow_stride  ('0),
      .rd_cmd       (rd_cmd),
      .bank         (bank),
      .tile_event   (tile_event),
      .row_owner    (row_owner),
      .tile_begin   (tile_begin),
      .tile_bank    (tile_bank),
      .tile_left_pad(tile_left_pad),
      .tile_col_last(tile_col_last),
      .frames_done  (frames_done),
      .prior_done   (prior_done),
      .tile_err     (tile_err),
      .busy         (seq_busy)
  );

  // Level scheduler
  dof_lvl u_lvl (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (unit_job),
      .bank      (bank),
      .pass      (pass),
      .rec_source(rec_source),
      .coarse_rd (coarse_rd),
      .flow      (flow),
      .prop      (prop),
      .recown    (recown),
      .drain_desc(drain_desc)
  );

  // Check that a job starts only with the loader and the scheduler idle
  // The flow source's idle output is a cut point, so the scheduler is checked without it.
  assert property (@(posedge clk) !checking || !start ||
                   (!seq_busy && 4'(u_lvl.state) == 4'd0 && !u_lvl.desc_valid &&
                    !u_lvl.release_valid));

  // Check the bank owners at job start
  // The sequencer is also idle with no offer pending, so its re-initialization of the owners
  // can never change them.
  assert property (@(posedge clk) !checking || !start ||
                   (u_seq.bank_owner == {BANK_OWN_LOADER, BANK_OWN_LOADER} &&
                    3'(u_seq.state_q) == 3'd0 && !bank.valid));

  // Reach a job start after an abort that caught a bank with the solver
  logic aborted_holding;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      aborted_holding <= 1'b0;
    end else if (abort && u_seq.bank_owner != {BANK_OWN_LOADER, BANK_OWN_LOADER}) begin
      aborted_holding <= 1'b1;
    end
  end

  cover property (@(posedge clk) checking && start && aborted_holding);

endmodule
