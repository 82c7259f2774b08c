// Gradient and coarse flow arrays with flat ports

module dof_tmem_coarse_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_abort,

    input  logic       pass_start,
    input  pass_t      pass_pass,
    input  tile_desc_t pass_desc,
    output logic       pass_coarse_done,

    input  logic                                   coarse_rd_req_valid,
    output logic                                   coarse_rd_req_ready,
    input  logic                                   coarse_rd_req_we,
    input  logic [               CFLOW_ADDR_W-1:0] coarse_rd_req_addr,
    input  logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] coarse_rd_req_wdata,
    output logic                                   coarse_rd_rsp_valid,
    output logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] coarse_rd_rsp_rdata,

    input  logic                                   prior_wr_req_valid,
    output logic                                   prior_wr_req_ready,
    input  logic                                   prior_wr_req_we,
    input  logic [               CFLOW_ADDR_W-1:0] prior_wr_req_addr,
    input  logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] prior_wr_req_wdata,
    output logic                                   prior_wr_rsp_valid,
    output logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] prior_wr_rsp_rdata,

    input  logic      sink_valid,
    output logic      sink_ready,
    input  sor_beat_t sink_data,

    output logic       stored_valid,
    input  logic       stored_ready,
    output grad_beat_t stored_data,

    output logic busy
);

  dof_pass_if pass (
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
  dof_stream_if #(
      .T(sor_beat_t)
  ) sink (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) stored (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign pass.start = pass_start;
  assign pass.pass = pass_pass;
  assign pass.desc = pass_desc;
  assign pass_coarse_done = pass.coarse_done;
  assign coarse_rd.req_valid = coarse_rd_req_valid;
  assign coarse_rd.req_we = coarse_rd_req_we;
  assign coarse_rd.req_addr = coarse_rd_req_addr;
  assign coarse_rd.req_wdata = coarse_rd_req_wdata;
  assign coarse_rd_req_ready = coarse_rd.req_ready;
  assign coarse_rd_rsp_valid = coarse_rd.rsp_valid;
  assign coarse_rd_rsp_rdata = coarse_rd.rsp_rdata;
  assign prior_wr.req_valid = prior_wr_req_valid;
  assign prior_wr.req_we = prior_wr_req_we;
  assign prior_wr.req_addr = prior_wr_req_addr;
  assign prior_wr.req_wdata = prior_wr_req_wdata;
  assign prior_wr_req_ready = prior_wr.req_ready;
  assign prior_wr_rsp_valid = prior_wr.rsp_valid;
  assign prior_wr_rsp_rdata = prior_wr.rsp_rdata;
  assign sink.valid = sink_valid;
  assign sink.data = sink_data;
  assign sink_ready = sink.ready;
  assign stored_valid = stored.valid;
  assign stored_data = stored.data;
  assign stored.ready = stored_ready;

  dof_tmem_coarse u_coarse (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (job_abort),
      .pass     (pass.coarse),
      .coarse_rd(coarse_rd.server),
      .prior_wr (prior_wr.server),
      .sink     (sink.dst),
      .stored   (stored.src),
      .busy     (busy)
  );

endmodule
