// Record former, drain and statistics with flat ports

module dof_out_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_out_idle,

    input  logic       pass_start,
    input  pass_t      pass_pass,
    input  tile_desc_t pass_desc,
    output logic       pass_sink_done,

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

    output logic                  rec_drain_req_valid,
    input  logic                  rec_drain_req_ready,
    output logic                  rec_drain_req_we,
    output logic [REC_ADDR_W-1:0] rec_drain_req_addr,
    output logic [REC_WORD_W-1:0] rec_drain_req_wdata,
    input  logic                  rec_drain_rsp_valid,
    input  logic [REC_WORD_W-1:0] rec_drain_rsp_rdata,

    output logic                    recown_drain_done_valid,
    output logic       [ ROW_W-1:0] recown_drain_done_row,
    input  row_owner_e [TILE_H-1:0] recown_owner,

    input  logic       drain_desc_valid,
    output logic       drain_desc_ready,
    input  tile_desc_t drain_desc_data,

    output logic    wr_cmd_valid,
    input  logic    wr_cmd_ready,
    output wr_cmd_t wr_cmd_data,

    output logic     wr_beat_valid,
    input  logic     wr_beat_ready,
    output wr_beat_t wr_beat_data,

    output logic    check_cmd_valid,
    input  logic    check_cmd_ready,
    output rd_cmd_t check_cmd_data,

    input  logic     check_beat_valid,
    output logic     check_beat_ready,
    input  rd_beat_t check_beat_data,

    output logic       check_event_valid,
    input  logic       check_event_ready,
    output err_event_t check_event_data
);

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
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
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_drain (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_recown_if recown (
      .clk  (clk),
      .rst_n(rst_n)
  );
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
  dof_stream_if #(
      .T(err_event_t)
  ) check_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_out_idle = job.out_idle;
  assign pass.start = pass_start;
  assign pass.pass = pass_pass;
  assign pass.desc = pass_desc;
  assign pass_sink_done = pass.sink_done;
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
  assign rec_drain_req_valid = rec_drain.req_valid;
  assign rec_drain_req_we = rec_drain.req_we;
  assign rec_drain_req_addr = rec_drain.req_addr;
  assign rec_drain_req_wdata = rec_drain.req_wdata;
  assign rec_drain.req_ready = rec_drain_req_ready;
  assign rec_drain.rsp_valid = rec_drain_rsp_valid;
  assign rec_drain.rsp_rdata = rec_drain_rsp_rdata;
  assign recown_drain_done_valid = recown.drain_done_valid;
  assign recown_drain_done_row = recown.drain_done_row;
  assign recown.owner = recown_owner;
  assign drain_desc.valid = drain_desc_valid;
  assign drain_desc.data = drain_desc_data;
  assign drain_desc_ready = drain_desc.ready;
  assign wr_cmd_valid = wr_cmd.valid;
  assign wr_cmd_data = wr_cmd.data;
  assign wr_cmd.ready = wr_cmd_ready;
  assign wr_beat_valid = wr_beat.valid;
  assign wr_beat_data = wr_beat.data;
  assign wr_beat.ready = wr_beat_ready;
  assign check_cmd_valid = check_cmd.valid;
  assign check_cmd_data = check_cmd.data;
  assign check_cmd.ready = check_cmd_ready;
  assign check_beat.valid = check_beat_valid;
  assign check_beat.data = check_beat_data;
  assign check_beat_ready = check_beat.ready;
  assign check_event_valid = check_event.valid;
  assign check_event_data = check_event.data;
  assign check_event.ready = check_event_ready;

  dof_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.out),
      .pass       (pass.sink),
      .sor        (sor.dst),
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

endmodule
