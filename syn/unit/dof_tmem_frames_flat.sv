// Tile bank frame arrays with flat ports

module dof_tmem_frames_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        frame_wr_req_valid,
    output logic                        frame_wr_req_ready,
    input  logic                        frame_wr_req_we,
    input  logic [1+2+FRAME_ADDR_W-1:0] frame_wr_req_addr,
    input  logic [    FRAME_WORD_W-1:0] frame_wr_req_wdata,

    input  logic                         coarse_wr_req_valid,
    output logic                         coarse_wr_req_ready,
    input  logic                         coarse_wr_req_we,
    input  logic [1+2+CFRAME_ADDR_W-1:0] coarse_wr_req_addr,
    input  logic [    CFRAME_WORD_W-1:0] coarse_wr_req_wdata,

    input  logic                                      read_en,
    input  logic                                      read_bank,
    input  logic [FRAME_ADDR_W-1:0]                   read_word,
    input  logic [ MASK_ADDR_W-1:0]                   read_mask_word,
    output logic [             2:0][FRAME_WORD_W-1:0] read_frames,
    output logic [MASK_WORD_PX-1:0]                   read_mask,

    input  logic                                        read_coarse,
    input  logic [CFRAME_ADDR_W-1:0]                    read_coarse_word,
    output logic [              2:0][CFRAME_WORD_W-1:0] read_coarse_frames,

    output logic busy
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

  // Connect the ports
  assign frame_wr.req_valid = frame_wr_req_valid;
  assign frame_wr.req_we = frame_wr_req_we;
  assign frame_wr.req_addr = frame_wr_req_addr;
  assign frame_wr.req_wdata = frame_wr_req_wdata;
  assign frame_wr_req_ready = frame_wr.req_ready;
  assign coarse_wr.req_valid = coarse_wr_req_valid;
  assign coarse_wr.req_we = coarse_wr_req_we;
  assign coarse_wr.req_addr = coarse_wr_req_addr;
  assign coarse_wr.req_wdata = coarse_wr_req_wdata;
  assign coarse_wr_req_ready = coarse_wr.req_ready;

  dof_tmem_frames u_frames (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_wr          (frame_wr.server),
      .coarse_wr         (coarse_wr.server),
      .read_en           (read_en),
      .read_bank         (read_bank),
      .read_word         (read_word),
      .read_mask_word    (read_mask_word),
      .read_frames       (read_frames),
      .read_mask         (read_mask),
      .read_coarse       (read_coarse),
      .read_coarse_word  (read_coarse_word),
      .read_coarse_frames(read_coarse_frames),
      .busy              (busy)
  );

endmodule
