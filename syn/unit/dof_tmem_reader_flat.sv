// Frame reader with flat ports

module dof_tmem_reader_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                job_abort,
    input logic                depth12,
    input logic                mask_en,
    input logic [         7:0] sat8,
    input logic [SAMPLE_W-1:0] sat12,

    input logic       pass_start,
    input pass_t      pass_pass,
    input tile_desc_t pass_desc,

    output logic                                      read_en,
    output logic                                      read_bank,
    output logic [FRAME_ADDR_W-1:0]                   read_word,
    output logic [ MASK_ADDR_W-1:0]                   read_mask_word,
    input  logic [             2:0][FRAME_WORD_W-1:0] read_frames,
    input  logic [MASK_WORD_PX-1:0]                   read_mask,

    output logic                                        read_coarse,
    output logic [CFRAME_ADDR_W-1:0]                    read_coarse_word,
    input  logic [              2:0][CFRAME_WORD_W-1:0] read_coarse_frames,

    output logic        words_valid,
    input  logic        words_ready,
    output frame_word_t words_data,

    output logic busy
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

  // Connect the ports
  assign pass.start  = pass_start;
  assign pass.pass   = pass_pass;
  assign pass.desc   = pass_desc;
  assign words_valid = words.valid;
  assign words_data  = words.data;
  assign words.ready = words_ready;

  dof_tmem_reader u_reader (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (job_abort),
      .depth12           (depth12),
      .mask_en           (mask_en),
      .sat8              (sat8),
      .sat12             (sat12),
      .pass              (pass.unit),
      .read_en           (read_en),
      .read_bank         (read_bank),
      .read_word         (read_word),
      .read_mask_word    (read_mask_word),
      .read_frames       (read_frames),
      .read_mask         (read_mask),
      .read_coarse       (read_coarse),
      .read_coarse_word  (read_coarse_word),
      .read_coarse_frames(read_coarse_frames),
      .words             (words.src),
      .busy              (busy)
  );

endmodule
