// Tile memory

module dof_tmem
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.tmem job,

    dof_mem_port_if.server frame_wr,
    dof_mem_port_if.server coarse_wr,
    dof_mem_port_if.server rec_loader,
    dof_mem_port_if.server rec_source,
    dof_mem_port_if.server rec_former,
    dof_mem_port_if.server rec_drain,
    dof_mem_port_if.server coarse_rd,
    dof_mem_port_if.server prior_wr,

    dof_recown_if.table_owner recown,

    dof_pass_if.unit   pass,
    dof_pass_if.coarse pass_coarse,

    dof_stream_if.src words,
    dof_stream_if.dst sink,
    dof_stream_if.src stored
);

  logic read_en;
  logic read_bank;
  logic [FRAME_ADDR_W-1:0] read_word;
  logic [MASK_ADDR_W-1:0] read_mask_word;
  logic [2:0][FRAME_WORD_W-1:0] read_frames;
  logic [MASK_WORD_PX-1:0] read_mask;
  logic read_coarse;
  logic [CFRAME_ADDR_W-1:0] read_coarse_word;
  logic [2:0][CFRAME_WORD_W-1:0] read_coarse_frames;

  logic frames_busy;
  logic reader_busy;
  logic rec_busy;
  logic coarse_busy;
  logic prior_to_loader;

  // Hold the tile banks
  dof_tmem_frames u_frames (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_wr          (frame_wr),
      .coarse_wr         (coarse_wr),
      .read_en           (read_en),
      .read_bank         (read_bank),
      .read_word         (read_word),
      .read_mask_word    (read_mask_word),
      .read_frames       (read_frames),
      .read_mask         (read_mask),
      .read_coarse       (read_coarse),
      .read_coarse_word  (read_coarse_word),
      .read_coarse_frames(read_coarse_frames),
      .busy              (frames_busy)
  );

  // Stream frames to the warp
  dof_tmem_reader u_reader (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (job.abort),
      .depth12           (job.par.depth12),
      .mask_en           (job.job.mask_en),
      .sat8              (job.par.sat8),
      .sat12             (job.par.sat12),
      .pass              (pass),
      .read_en           (read_en),
      .read_bank         (read_bank),
      .read_word         (read_word),
      .read_mask_word    (read_mask_word),
      .read_frames       (read_frames),
      .read_mask         (read_mask),
      .read_coarse       (read_coarse),
      .read_coarse_word  (read_coarse_word),
      .read_coarse_frames(read_coarse_frames),
      .words             (words),
      .busy              (reader_busy)
  );

  // Serve the L0 record array
  dof_tmem_rec u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .rec_loader(rec_loader),
      .rec_source(rec_source),
      .rec_former(rec_former),
      .rec_drain (rec_drain),
      .busy      (rec_busy)
  );

  // Keep record-row ownership
  assign prior_to_loader = job.par.levels == 2'd1 && job.job.prior_en;

  dof_tmem_recown u_recown (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job.start),
      .prior_to_loader(prior_to_loader),
      .recown         (recown)
  );

  // Serve the gradient array and the coarse flow arrays
  dof_tmem_coarse u_coarse (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (job.abort),
      .pass     (pass_coarse),
      .coarse_rd(coarse_rd),
      .prior_wr (prior_wr),
      .sink     (sink),
      .stored   (stored),
      .busy     (coarse_busy)
  );

  assign job.tmem_idle = !(frames_busy || reader_busy || rec_busy || coarse_busy);

endmodule
