// Tile memory with flat ports

module dof_tmem_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    job_start,
    input  job_t    job_job,
    input  params_t job_par,
    input  logic    job_abort,
    output logic    job_tmem_idle,

    input  logic                        frame_wr_req_valid,
    output logic                        frame_wr_req_ready,
    input  logic                        frame_wr_req_we,
    input  logic [1+2+FRAME_ADDR_W-1:0] frame_wr_req_addr,
    input  logic [    FRAME_WORD_W-1:0] frame_wr_req_wdata,
    output logic                        frame_wr_rsp_valid,
    output logic [    FRAME_WORD_W-1:0] frame_wr_rsp_rdata,

    input  logic                         coarse_wr_req_valid,
    output logic                         coarse_wr_req_ready,
    input  logic                         coarse_wr_req_we,
    input  logic [1+2+CFRAME_ADDR_W-1:0] coarse_wr_req_addr,
    input  logic [    CFRAME_WORD_W-1:0] coarse_wr_req_wdata,
    output logic                         coarse_wr_rsp_valid,
    output logic [    CFRAME_WORD_W-1:0] coarse_wr_rsp_rdata,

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

    input  logic                    recown_loader_done_valid,
    input  logic       [ ROW_W-1:0] recown_loader_done_row,
    input  logic                    recown_solver_release,
    input  logic                    recown_drain_done_valid,
    input  logic       [ ROW_W-1:0] recown_drain_done_row,
    output row_owner_e [TILE_H-1:0] recown_owner,

    input  logic       pass_start,
    input  pass_t      pass_pass,
    input  tile_desc_t pass_desc,
    output logic       pass_coarse_done,

    output logic        words_valid,
    input  logic        words_ready,
    output frame_word_t words_data,

    input  logic      sink_valid,
    output logic      sink_ready,
    input  sor_beat_t sink_data,

    output logic       stored_valid,
    input  logic       stored_ready,
    output grad_beat_t stored_data
);

  dof_job_if job (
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
  assign job.start = job_start;
  assign job.job = job_job;
  assign job.par = job_par;
  assign job.abort = job_abort;
  assign job_tmem_idle = job.tmem_idle;
  assign frame_wr.req_valid = frame_wr_req_valid;
  assign frame_wr.req_we = frame_wr_req_we;
  assign frame_wr.req_addr = frame_wr_req_addr;
  assign frame_wr.req_wdata = frame_wr_req_wdata;
  assign frame_wr_req_ready = frame_wr.req_ready;
  assign frame_wr_rsp_valid = frame_wr.rsp_valid;
  assign frame_wr_rsp_rdata = frame_wr.rsp_rdata;
  assign coarse_wr.req_valid = coarse_wr_req_valid;
  assign coarse_wr.req_we = coarse_wr_req_we;
  assign coarse_wr.req_addr = coarse_wr_req_addr;
  assign coarse_wr.req_wdata = coarse_wr_req_wdata;
  assign coarse_wr_req_ready = coarse_wr.req_ready;
  assign coarse_wr_rsp_valid = coarse_wr.rsp_valid;
  assign coarse_wr_rsp_rdata = coarse_wr.rsp_rdata;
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
  assign recown.loader_done_valid = recown_loader_done_valid;
  assign recown.loader_done_row = recown_loader_done_row;
  assign recown.solver_release = recown_solver_release;
  assign recown.drain_done_valid = recown_drain_done_valid;
  assign recown.drain_done_row = recown_drain_done_row;
  assign recown_owner = recown.owner;
  assign pass.start = pass_start;
  assign pass.pass = pass_pass;
  assign pass.desc = pass_desc;
  assign pass_coarse_done = pass.coarse_done;
  assign words_valid = words.valid;
  assign words_data = words.data;
  assign words.ready = words_ready;
  assign sink.valid = sink_valid;
  assign sink.data = sink_data;
  assign sink_ready = sink.ready;
  assign stored_valid = stored.valid;
  assign stored_data = stored.data;
  assign stored.ready = stored_ready;

  dof_tmem u_tmem (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.tmem),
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
      .sink       (sink.dst),
      .stored     (stored.src)
  );

endmodule
