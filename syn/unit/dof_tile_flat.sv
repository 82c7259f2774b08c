// Tiling and loading with flat ports

module dof_tile_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_tile_idle,

    output logic    rd_cmd_valid,
    input  logic    rd_cmd_ready,
    output rd_cmd_t rd_cmd_data,

    input  logic     rd_beat_valid,
    output logic     rd_beat_ready,
    input  rd_beat_t rd_beat_data,

    output logic                        frame_wr_req_valid,
    input  logic                        frame_wr_req_ready,
    output logic                        frame_wr_req_we,
    output logic [1+2+FRAME_ADDR_W-1:0] frame_wr_req_addr,
    output logic [    FRAME_WORD_W-1:0] frame_wr_req_wdata,
    input  logic                        frame_wr_rsp_valid,
    input  logic [    FRAME_WORD_W-1:0] frame_wr_rsp_rdata,

    output logic                  rec_wr_req_valid,
    input  logic                  rec_wr_req_ready,
    output logic                  rec_wr_req_we,
    output logic [REC_ADDR_W-1:0] rec_wr_req_addr,
    output logic [REC_WORD_W-1:0] rec_wr_req_wdata,
    input  logic                  rec_wr_rsp_valid,
    input  logic [REC_WORD_W-1:0] rec_wr_rsp_rdata,

    output logic                                   prior_wr_req_valid,
    input  logic                                   prior_wr_req_ready,
    output logic                                   prior_wr_req_we,
    output logic [               CFLOW_ADDR_W-1:0] prior_wr_req_addr,
    output logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] prior_wr_req_wdata,
    input  logic                                   prior_wr_rsp_valid,
    input  logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] prior_wr_rsp_rdata,

    input logic planes_done,

    output logic       bank_valid,
    input  logic       bank_ready,
    output tile_desc_t bank_desc,
    input  logic       bank_release_valid,
    input  logic       bank_release_bank,
    input  logic       bank_prior_release,

    output logic                    recown_loader_done_valid,
    output logic       [ ROW_W-1:0] recown_loader_done_row,
    input  row_owner_e [TILE_H-1:0] recown_owner,

    output logic       tile_event_valid,
    input  logic       tile_event_ready,
    output err_event_t tile_event_data
);

  dof_job_if job (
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
  dof_mem_port_if #(
      .AW(1 + 2 + FRAME_ADDR_W),
      .DW(FRAME_WORD_W)
  ) frame_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(REC_ADDR_W),
      .DW(REC_WORD_W)
  ) rec_wr (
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
  dof_bank_if bank (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_recown_if recown (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) tile_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_tile_idle = job.tile_idle;
  assign rd_cmd_valid = rd_cmd.valid;
  assign rd_cmd_data = rd_cmd.data;
  assign rd_cmd.ready = rd_cmd_ready;
  assign rd_beat.valid = rd_beat_valid;
  assign rd_beat.data = rd_beat_data;
  assign rd_beat_ready = rd_beat.ready;
  assign frame_wr_req_valid = frame_wr.req_valid;
  assign frame_wr_req_we = frame_wr.req_we;
  assign frame_wr_req_addr = frame_wr.req_addr;
  assign frame_wr_req_wdata = frame_wr.req_wdata;
  assign frame_wr.req_ready = frame_wr_req_ready;
  assign frame_wr.rsp_valid = frame_wr_rsp_valid;
  assign frame_wr.rsp_rdata = frame_wr_rsp_rdata;
  assign rec_wr_req_valid = rec_wr.req_valid;
  assign rec_wr_req_we = rec_wr.req_we;
  assign rec_wr_req_addr = rec_wr.req_addr;
  assign rec_wr_req_wdata = rec_wr.req_wdata;
  assign rec_wr.req_ready = rec_wr_req_ready;
  assign rec_wr.rsp_valid = rec_wr_rsp_valid;
  assign rec_wr.rsp_rdata = rec_wr_rsp_rdata;
  assign prior_wr_req_valid = prior_wr.req_valid;
  assign prior_wr_req_we = prior_wr.req_we;
  assign prior_wr_req_addr = prior_wr.req_addr;
  assign prior_wr_req_wdata = prior_wr.req_wdata;
  assign prior_wr.req_ready = prior_wr_req_ready;
  assign prior_wr.rsp_valid = prior_wr_rsp_valid;
  assign prior_wr.rsp_rdata = prior_wr_rsp_rdata;
  assign bank_valid = bank.valid;
  assign bank_desc = bank.desc;
  assign bank.ready = bank_ready;
  assign bank.release_valid = bank_release_valid;
  assign bank.release_bank = bank_release_bank;
  assign bank.prior_release = bank_prior_release;
  assign recown_loader_done_valid = recown.loader_done_valid;
  assign recown_loader_done_row = recown.loader_done_row;
  assign recown.owner = recown_owner;
  assign tile_event_valid = tile_event.valid;
  assign tile_event_data = tile_event.data;
  assign tile_event.ready = tile_event_ready;

  dof_tile u_tile (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.tile),
      .rd_cmd     (rd_cmd.src),
      .rd_beat    (rd_beat.dst),
      .frame_wr   (frame_wr.client),
      .rec_wr     (rec_wr.client),
      .prior_wr   (prior_wr.client),
      .planes_done(planes_done),
      .bank       (bank.loader),
      .recown     (recown.loader),
      .tile_event (tile_event.src)
  );

endmodule
