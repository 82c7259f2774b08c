// Tile memory

module dof_tmem
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.tmem job,

    dof_mem_port_if.server frame_wr,
    dof_mem_port_if.server rec_loader,
    dof_mem_port_if.server rec_source,
    dof_mem_port_if.server rec_former,
    dof_mem_port_if.server rec_drain,

    dof_recown_if.table_owner recown,

    dof_pass_if.unit  pass,
    dof_stream_if.src frame
);

  // Arrays of the multi-level release
  // The L1 and L2 tile bank planes, the gradient array and the coarse flow arrays are sized here
  // and are not yet instantiated, because one-level jobs never use them.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned L1_TILE_PIXELS = (TILE_W / 2) * (TILE_H / 2);
  localparam int unsigned L2_TILE_PIXELS = (TILE_W / 4) * (TILE_H / 4);
  localparam int unsigned COARSE_FRAME_WORDS = (L1_TILE_PIXELS + L2_TILE_PIXELS) / FRAME_WORD_PX;
  localparam int unsigned COARSE_FLAG_WORDS = (L1_TILE_PIXELS + L2_TILE_PIXELS) / MASK_WORD_PX;
  localparam int unsigned GRAD_WORD_W = $bits(grad_t);
  localparam int unsigned GRAD_WORDS = L1_TILE_PIXELS;
  localparam int unsigned FLOW_WORD_W = $bits(flow_t);
  localparam int unsigned L1_FLOW_WORDS = L1_TILE_PIXELS;
  localparam int unsigned L2_FLOW_WORDS = L2_TILE_PIXELS;
  /* verilator lint_on UNUSEDPARAM */

  logic read_en;
  logic read_bank;
  logic [FRAME_ADDR_W-1:0] read_word;
  logic [MASK_ADDR_W-1:0] read_mask_word;
  logic [2:0][FRAME_WORD_W-1:0] read_frames;
  logic [MASK_WORD_PX-1:0] read_mask;

  logic frames_busy;
  logic reader_busy;
  logic rec_busy;
  logic prior_to_loader;

  // Hold the tile banks
  dof_tmem_frames u_frames (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_wr      (frame_wr),
      .read_en       (read_en),
      .read_bank     (read_bank),
      .read_word     (read_word),
      .read_mask_word(read_mask_word),
      .read_frames   (read_frames),
      .read_mask     (read_mask),
      .busy          (frames_busy)
  );

  // Stream frames to the solver
  dof_tmem_reader u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (job.abort),
      .depth12       (job.par.depth12),
      .mask_en       (job.job.mask_en),
      .sat8          (job.par.sat8),
      .sat12         (job.par.sat12),
      .pass          (pass),
      .read_en       (read_en),
      .read_bank     (read_bank),
      .read_word     (read_word),
      .read_mask_word(read_mask_word),
      .read_frames   (read_frames),
      .read_mask     (read_mask),
      .frame         (frame),
      .busy          (reader_busy)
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

  assign job.tmem_idle = !(frames_busy || reader_busy || rec_busy);

endmodule
