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
  localparam int unsigned SECTION_WORDS = 1024;
  localparam int unsigned SECTIONS = FRAME_WORDS / SECTION_WORDS;
  localparam int unsigned SECTION_ADDR_W = $clog2(SECTION_WORDS);
  localparam int unsigned SECTION_W = FRAME_ADDR_W - SECTION_ADDR_W;

  logic write_ready_q;
  logic write_valid_q;
  logic write_bank_q;
  logic [1:0] write_sel_q;
  logic [FRAME_ADDR_W-1:0] write_word_q;
  logic [FRAME_WORD_W-1:0] write_data_q;
  logic [SECTION_W-1:0] write_section;
  logic [SECTION_W-1:0] read_section;

  logic coarse_valid_q;
  logic coarse_bank_q;
  logic [1:0] coarse_sel_q;
  logic [CFRAME_ADDR_W-1:0] coarse_word_q;
  logic [CFRAME_WORD_W-1:0] coarse_data_q;
  logic frame_read;

  logic write_applied_q;
  logic coarse_applied_q;
  logic read_applied_q;
  logic read_bank_applied_q;
  logic [SECTION_W-1:0] read_section_applied_q;
  logic read_bank_q;
  logic [SECTION_W-1:0] read_section_q;

  logic [BANKS-1:0][FRAMES-1:0][SECTIONS-1:0][FRAME_WORD_W-1:0] frame_rdata;
  logic [BANKS-1:0][MASK_WORD_PX-1:0] mask_rdata;
  logic [BANKS-1:0][FRAMES-1:0][CFRAME_WORD_W-1:0] coarse_rdata;

  // Accept every frame and coarse write
  // Both write registers empty every cycle, because the loader and the pyramid fill the bank that
  // the frame reader is not using. The two ports therefore never stall and share one ready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ready_q  <= 1'b0;
      write_valid_q  <= 1'b0;
      coarse_valid_q <= 1'b0;
    end else begin
      write_ready_q  <= 1'b1;
      write_valid_q  <= frame_wr.req_valid && write_ready_q;
      coarse_valid_q <= coarse_wr.req_valid && coarse_wr.req_we && write_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_wr.req_valid && write_ready_q) begin
      {write_bank_q, write_sel_q, write_word_q} <= frame_wr.req_addr;
      write_data_q <= frame_wr.req_wdata;
    end
    if (coarse_wr.req_valid && write_ready_q) begin
      {coarse_bank_q, coarse_sel_q, coarse_word_q} <= coarse_wr.req_addr;
      coarse_data_q <= coarse_wr.req_wdata;
    end
  end

  assign frame_wr.req_ready = write_ready_q;
  assign frame_wr.rsp_valid = 1'b0;
  assign frame_wr.rsp_rdata = '0;

  assign coarse_wr.req_ready = write_ready_q;
  assign coarse_wr.rsp_valid = 1'b0;
  assign coarse_wr.rsp_rdata = '0;

  assign frame_read = read_en && !read_coarse;
  assign write_section = write_word_q[FRAME_ADDR_W-1:SECTION_ADDR_W];
  assign read_section = read_word[FRAME_ADDR_W-1:SECTION_ADDR_W];

  // Build the banks
  // Every RAM takes its enable, write enable, address and data straight from its own register,
  // because a shared address mux in front of 72 macros cannot meet 400 MHz. A frame array is cut
  // into sections of four macro rows, so no register bit drives more than 12 macro pins. The
  // read data therefore follows read_en by two cycles.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic read_hit;
    logic coarse_read_hit;
    assign read_hit = frame_read && read_bank == 1'(bank);
    assign coarse_read_hit = read_en && read_coarse && read_bank == 1'(bank);

    for (genvar sel = 0; sel < FRAMES; sel++) begin : g_frame
      logic write_hit;
      assign write_hit = write_valid_q && write_bank_q == 1'(bank) && write_sel_q == 2'(sel);

      for (genvar section = 0; section < SECTIONS; section++) begin : g_section
        logic section_write;
        logic section_read;

        assign section_write = write_hit && write_section == SECTION_W'(section);
        assign section_read  = read_hit && read_section == SECTION_W'(section);

        dof_sp_ram_staged #(
            .DEPTH(SECTION_WORDS),
            .WIDTH(FRAME_WORD_W)
        ) u_ram (
            .clk       (clk),
            .rst_n     (rst_n),
            .write     (section_write),
            .write_addr(write_word_q[SECTION_ADDR_W-1:0]),
            .write_data(write_data_q),
            .read      (section_read),
            .read_addr (read_word[SECTION_ADDR_W-1:0]),
            .rdata     (frame_rdata[bank][sel][section])
        );
      end

      logic coarse_write_hit;
      assign coarse_write_hit = coarse_valid_q && coarse_bank_q == 1'(bank) &&
          coarse_sel_q == 2'(sel);

      dof_sp_ram_staged #(
          .DEPTH(CFRAME_WORDS),
          .WIDTH(CFRAME_WORD_W)
      ) u_coarse_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (coarse_write_hit),
          .write_addr(coarse_word_q),
          .write_data(coarse_data_q),
          .read      (coarse_read_hit),
          .read_addr (read_coarse_word),
          .rdata     (coarse_rdata[bank][sel])
      );

`ifndef SYNTHESIS
      assert property (@(posedge clk) disable iff (!rst_n) !(coarse_write_hit && coarse_read_hit))
      else $error("dof_tmem_frames: coarse write and read meet in bank %0d", bank);
`endif
    end

    logic mask_write_hit;
    assign mask_write_hit = write_valid_q && write_bank_q == 1'(bank) && write_sel_q == SEL_MASK;

    dof_sp_ram_staged #(
        .DEPTH(MASK_WORDS),
        .WIDTH(MASK_WORD_PX)
    ) u_mask_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .write     (mask_write_hit),
        .write_addr(write_word_q[MASK_ADDR_W-1:0]),
        .write_data(write_data_q[MASK_WORD_PX-1:0]),
        .read      (read_hit),
        .read_addr (read_mask_word),
        .rdata     (mask_rdata[bank])
    );
  end

  // Follow the read to the arrays
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_applied_q <= 1'b0;
      coarse_applied_q <= 1'b0;
      read_applied_q <= 1'b0;
      read_bank_applied_q <= 1'b0;
      read_section_applied_q <= '0;
      read_bank_q <= 1'b0;
      read_section_q <= '0;
    end else begin
      write_applied_q  <= write_valid_q;
      coarse_applied_q <= coarse_valid_q;
      read_applied_q   <= read_en;
      if (read_en) begin
        read_bank_applied_q <= read_bank;
        read_section_applied_q <= read_section;
      end
      if (read_applied_q) begin
        read_bank_q <= read_bank_applied_q;
        read_section_q <= read_section_applied_q;
      end
    end
  end

  // Return the read bank's words
  always_comb begin
    for (int sel = 0; sel < FRAMES; sel++) begin
      read_frames[sel] = frame_rdata[read_bank_q][sel][read_section_q];
    end
  end

  assign read_mask = mask_rdata[read_bank_q];
  assign read_coarse_frames = coarse_rdata[read_bank_q];

  assign busy = write_valid_q || coarse_valid_q || write_applied_q || coarse_applied_q;

endmodule
