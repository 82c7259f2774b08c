// Tile bank frame and mask arrays

module dof_tmem_frames
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_mem_port_if.server frame_wr,
    dof_mem_port_if.server coarse_wr,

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

  localparam int unsigned BANKS = 2;
  localparam int unsigned FRAMES = 3;
  localparam logic [1:0] SEL_MASK = 2'd3;

  logic write_ready_q;
  logic write_valid_q;
  logic write_bank_q;
  logic [1:0] write_sel_q;
  logic [FRAME_ADDR_W-1:0] write_word_q;
  logic [FRAME_WORD_W-1:0] write_data_q;
  logic read_bank_q;

  logic coarse_ready_q;
  logic coarse_valid_q;
  logic coarse_bank_q;
  logic [1:0] coarse_sel_q;
  logic [CFRAME_ADDR_W-1:0] coarse_word_q;
  logic [CFRAME_WORD_W-1:0] coarse_data_q;
  logic frame_read;

  logic [BANKS-1:0][FRAMES-1:0][FRAME_WORD_W-1:0] frame_rdata;
  logic [BANKS-1:0][MASK_WORD_PX-1:0] mask_rdata;
  logic [BANKS-1:0][FRAMES-1:0][CFRAME_WORD_W-1:0] coarse_rdata;

  // Accept every write
  // The loader and the frame reader always work on different banks, so the write register
  // empties every cycle and the port never stalls.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ready_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      write_ready_q <= 1'b1;
      write_valid_q <= frame_wr.req_valid && write_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_wr.req_valid && write_ready_q) begin
      {write_bank_q, write_sel_q, write_word_q} <= frame_wr.req_addr;
      write_data_q <= frame_wr.req_wdata;
    end
  end

  assign frame_wr.req_ready = write_ready_q;
  assign frame_wr.rsp_valid = 1'b0;
  assign frame_wr.rsp_rdata = '0;

  // Accept every coarse write
  // The pyramid fills the loading bank like the loader, so this register also empties every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse_ready_q <= 1'b0;
      coarse_valid_q <= 1'b0;
    end else begin
      coarse_ready_q <= 1'b1;
      coarse_valid_q <= coarse_wr.req_valid && coarse_wr.req_we && coarse_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_wr.req_valid && coarse_ready_q) begin
      {coarse_bank_q, coarse_sel_q, coarse_word_q} <= coarse_wr.req_addr;
      coarse_data_q <= coarse_wr.req_wdata;
    end
  end

  assign coarse_wr.req_ready = coarse_ready_q;
  assign coarse_wr.rsp_valid = 1'b0;
  assign coarse_wr.rsp_rdata = '0;

  assign frame_read = read_en && !read_coarse;

  // Build the banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic read_hit;
    logic coarse_read_hit;
    assign read_hit = frame_read && read_bank == 1'(bank);
    assign coarse_read_hit = read_en && read_coarse && read_bank == 1'(bank);

    for (genvar sel = 0; sel < FRAMES; sel++) begin : g_frame
      logic write_hit;
      assign write_hit = write_valid_q && write_bank_q == 1'(bank) && write_sel_q == 2'(sel);

      dof_sp_ram #(
          .DEPTH(FRAME_WORDS),
          .WIDTH(FRAME_WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (write_hit || read_hit),
          .we   (write_hit),
          .addr (write_hit ? write_word_q : read_word),
          .wdata(write_data_q),
          .rdata(frame_rdata[bank][sel])
      );

      logic coarse_write_hit;
      assign coarse_write_hit = coarse_valid_q && coarse_bank_q == 1'(bank) &&
          coarse_sel_q == 2'(sel);

      dof_sp_ram #(
          .DEPTH(CFRAME_WORDS),
          .WIDTH(CFRAME_WORD_W)
      ) u_coarse_ram (
          .clk  (clk),
          .en   (coarse_write_hit || coarse_read_hit),
          .we   (coarse_write_hit),
          .addr (coarse_write_hit ? coarse_word_q : read_coarse_word),
          .wdata(coarse_data_q),
          .rdata(coarse_rdata[bank][sel])
      );

`ifndef SYNTHESIS
      assert property (@(posedge clk) disable iff (!rst_n) !(coarse_write_hit && coarse_read_hit))
      else $error("dof_tmem_frames: coarse write and read meet in bank %0d", bank);
`endif
    end

    logic mask_write_hit;
    assign mask_write_hit = write_valid_q && write_bank_q == 1'(bank) && write_sel_q == SEL_MASK;

    dof_sp_ram #(
        .DEPTH(MASK_WORDS),
        .WIDTH(MASK_WORD_PX)
    ) u_mask_ram (
        .clk  (clk),
        .en   (mask_write_hit || read_hit),
        .we   (mask_write_hit),
        .addr (mask_write_hit ? write_word_q[MASK_ADDR_W-1:0] : read_mask_word),
        .wdata(write_data_q[MASK_WORD_PX-1:0]),
        .rdata(mask_rdata[bank])
    );
  end

  // Return the read bank's words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else if (read_en) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_frames = frame_rdata[read_bank_q];
  assign read_mask = mask_rdata[read_bank_q];
  assign read_coarse_frames = coarse_rdata[read_bank_q];

  assign busy = write_valid_q || coarse_valid_q;

endmodule
