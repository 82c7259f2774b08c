// L0 record array with flat ports

module dof_tmem_rec_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  rec_loader_req_valid,
    output logic                  rec_loader_req_ready,
    input  logic                  rec_loader_req_we,
    input  logic [REC_ADDR_W-1:0] rec_loader_req_addr,
    input  logic [REC_WORD_W-1:0] rec_loader_req_wdata,
    output logic                  rec_loader_rsp_valid,
    output logic [REC_WORD_W-1:0] rec_loader_rsp_rdata,

    input  logic                  rec_source_req_valid,
    output logic                  rec_source_req_ready,
    input  logic                  rec_source_req_we,
    input  logic [REC_ADDR_W-1:0] rec_source_req_addr,
    input  logic [REC_WORD_W-1:0] rec_source_req_wdata,
    output logic                  rec_source_rsp_valid,
    output logic [REC_WORD_W-1:0] rec_source_rsp_rdata,

    input  logic                  rec_former_req_valid,
    output logic                  rec_former_req_ready,
    input  logic                  rec_former_req_we,
    input  logic [REC_ADDR_W-1:0] rec_former_req_addr,
    input  logic [REC_WORD_W-1:0] rec_former_req_wdata,
    output logic                  rec_former_rsp_valid,
    output logic [REC_WORD_W-1:0] rec_former_rsp_rdata,

    input  logic                  rec_drain_req_valid,
    output logic                  rec_drain_req_ready,
    input  logic                  rec_drain_req_we,
    input  logic [REC_ADDR_W-1:0] rec_drain_req_addr,
    input  logic [REC_WORD_W-1:0] rec_drain_req_wdata,
    output logic                  rec_drain_rsp_valid,
    output logic [REC_WORD_W-1:0] rec_drain_rsp_rdata,

    output logic busy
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

  // Connect the ports
  assign rec_loader.req_valid = rec_loader_req_valid;
  assign rec_loader.req_we = rec_loader_req_we;
  assign rec_loader.req_addr = rec_loader_req_addr;
  assign rec_loader.req_wdata = rec_loader_req_wdata;
  assign rec_loader_req_ready = rec_loader.req_ready;
  assign rec_loader_rsp_valid = rec_loader.rsp_valid;
  assign rec_loader_rsp_rdata = rec_loader.rsp_rdata;
  assign rec_source.req_valid = rec_source_req_valid;
  assign rec_source.req_we = rec_source_req_we;
  assign rec_source.req_addr = rec_source_req_addr;
  assign rec_source.req_wdata = rec_source_req_wdata;
  assign rec_source_req_ready = rec_source.req_ready;
  assign rec_source_rsp_valid = rec_source.rsp_valid;
  assign rec_source_rsp_rdata = rec_source.rsp_rdata;
  assign rec_former.req_valid = rec_former_req_valid;
  assign rec_former.req_we = rec_former_req_we;
  assign rec_former.req_addr = rec_former_req_addr;
  assign rec_former.req_wdata = rec_former_req_wdata;
  assign rec_former_req_ready = rec_former.req_ready;
  assign rec_former_rsp_valid = rec_former.rsp_valid;
  assign rec_former_rsp_rdata = rec_former.rsp_rdata;
  assign rec_drain.req_valid = rec_drain_req_valid;
  assign rec_drain.req_we = rec_drain_req_we;
  assign rec_drain.req_addr = rec_drain_req_addr;
  assign rec_drain.req_wdata = rec_drain_req_wdata;
  assign rec_drain_req_ready = rec_drain.req_ready;
  assign rec_drain_rsp_valid = rec_drain.rsp_valid;
  assign rec_drain_rsp_rdata = rec_drain.rsp_rdata;

  dof_tmem_rec u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .rec_loader(rec_loader.server),
      .rec_source(rec_source.server),
      .rec_former(rec_former.server),
      .rec_drain (rec_drain.server),
      .busy      (busy)
  );

endmodule
