// Record former with flat ports

module dof_out_former_flat
  import dof_pkg::*;
#(
    localparam int unsigned RESIDUAL_W = 40
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_abort,
    input logic       [       3:0] gradient_shift,
    input logic       [       3:0] residual_shift,
    input logic                    start,
    input logic       [ ROW_W-1:0] row_first,
    input logic       [ ROW_W-1:0] row_last,
    input logic       [ COL_W-1:0] col_first,
    input logic       [ COL_W-1:0] col_last,
    input row_owner_e [TILE_H-1:0] owner,

    input  logic      sor_valid,
    output logic      sor_ready,
    input  sor_beat_t sor_data,

    output logic                  rec_former_req_valid,
    input  logic                  rec_former_req_ready,
    output logic                  rec_former_req_we,
    output logic [REC_ADDR_W-1:0] rec_former_req_addr,
    output logic [REC_WORD_W-1:0] rec_former_req_wdata,
    input  logic                  rec_former_rsp_valid,
    input  logic [REC_WORD_W-1:0] rec_former_rsp_rdata,

    output logic                  sink_done,
    output logic [RESIDUAL_W-1:0] pass_residual,
    output logic                  idle
);

  dof_stream_if #(
      .T(sor_beat_t)
  ) sor (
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

  // Connect the ports
  assign sor.valid = sor_valid;
  assign sor.data = sor_data;
  assign sor_ready = sor.ready;
  assign rec_former_req_valid = rec_former.req_valid;
  assign rec_former_req_we = rec_former.req_we;
  assign rec_former_req_addr = rec_former.req_addr;
  assign rec_former_req_wdata = rec_former.req_wdata;
  assign rec_former.req_ready = rec_former_req_ready;
  assign rec_former.rsp_valid = rec_former_rsp_valid;
  assign rec_former.rsp_rdata = rec_former_rsp_rdata;

  // Build the former as dof_out does
  dof_out_former #(
      .RESIDUAL_W(RESIDUAL_W)
  ) u_former (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (job_abort),
      .gradient_shift(gradient_shift),
      .residual_shift(residual_shift),
      .start         (start),
      .row_first     (row_first),
      .row_last      (row_last),
      .col_first     (col_first),
      .col_last      (col_last),
      .owner         (owner),
      .sor           (sor.dst),
      .rec_former    (rec_former.client),
      .sink_done     (sink_done),
      .pass_residual (pass_residual),
      .idle          (idle)
  );

endmodule
