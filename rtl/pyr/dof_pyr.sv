// Gaussian pyramid of the loading tile

module dof_pyr
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.pyr job,

    dof_mem_port_if.mon    frame_wr,
    dof_mem_port_if.client coarse_wr,

    output logic planes_done
);

  localparam int unsigned WORD_COLS = TILE_W / FRAME_WORD_PX;
  localparam int unsigned WORD_COL_W = $clog2(WORD_COLS);
  localparam int unsigned L1_GROUP_PX = FRAME_WORD_PX / 2;
  localparam int unsigned L2_GROUP_PX = L1_GROUP_PX / 2;
  localparam int unsigned GROUP_W = $clog2(L1_W / L1_GROUP_PX);
  localparam int unsigned L1_PARTS = FRAME_WORD_PX / L1_GROUP_PX;
  localparam int unsigned L2_PARTS = FRAME_WORD_PX / L2_GROUP_PX;
  localparam int unsigned FRAMES = 3;
  localparam int unsigned L1_TILE_WORDS = FRAMES * L1_PIXELS / FRAME_WORD_PX;
  localparam int unsigned L2_TILE_WORDS = FRAMES * L2_PIXELS / FRAME_WORD_PX;
  localparam int unsigned WORDS_W = $clog2(L1_TILE_WORDS + L2_TILE_WORDS + 1);
  localparam int unsigned QUEUE_ENTRIES = 4;
  localparam logic [1:0] SEL_MASK = 2'd3;

  // Coarse word on its way to the bank
  typedef struct packed {
    logic bank;
    logic [1:0] frame;
    logic [CFRAME_ADDR_W-1:0] word;
    logic [FRAME_WORD_PX-1:0][CFRAME_PX_W-1:0] pixels;
  } coarse_t;

  logic enable;
  logic three_levels;
  logic flush;
  logic accept;
  logic [1:0] accept_sel;
  logic [FRAME_ADDR_W-1:0] accept_word;

  logic mask_write;
  logic mask_read;
  logic [MASK_WORD_PX-1:0] mask_rdata;

  logic word_valid_q;
  logic [1:0] word_frame_q;
  logic [FRAME_ADDR_W-1:0] word_addr_q;
  logic [FRAME_WORD_PX-1:0][SAMPLE_W-1:0] word_sample_q;
  logic [FRAME_WORD_PX-1:0] word_masked;
  logic [FRAME_WORD_PX-1:0] word_saturated;

  logic l0_valid_q;
  logic [1:0] l0_frame_q;
  logic [ROW_W-1:0] l0_row_q;
  logic [WORD_COL_W-1:0] l0_group_q;
  logic [FRAME_WORD_PX-1:0][SAMPLE_W-1:0] l0_sample_q;
  logic [FRAME_WORD_PX-1:0] l0_bad_q;

  logic l1_valid;
  logic [1:0] l1_frame;
  logic [ROW_W-1:0] l1_row;
  logic [GROUP_W-1:0] l1_group;
  logic [L1_GROUP_PX-1:0][SAMPLE_W-1:0] l1_sample;
  logic [L1_GROUP_PX-1:0] l1_bad;
  logic l1_busy;

  logic l2_valid;
  logic [1:0] l2_frame;
  logic [ROW_W-1:0] l2_row;
  logic [GROUP_W-1:0] l2_group;
  logic [L2_GROUP_PX-1:0][SAMPLE_W-1:0] l2_sample;
  logic [L2_GROUP_PX-1:0] l2_bad;
  logic l2_busy;

  logic bank_q;
  logic tile_active_q;
  logic [L1_PARTS-2:0][L1_GROUP_PX-1:0][CFRAME_PX_W-1:0] l1_parts_q;
  logic [L2_PARTS-2:0][L2_GROUP_PX-1:0][CFRAME_PX_W-1:0] l2_parts_q;
  logic l1_push;
  logic l2_push;
  coarse_t l1_entry;
  coarse_t l2_entry;
  logic l1_push_ready;
  logic l2_push_ready;
  logic l1_pop_valid;
  logic l2_pop_valid;
  coarse_t l1_pop;
  coarse_t l2_pop;
  logic [$clog2(QUEUE_ENTRIES+1)-1:0] l1_count;
  logic [$clog2(QUEUE_ENTRIES+1)-1:0] l2_count;
  coarse_t write_entry;
  logic select_l2;
  logic hold_q;
  logic hold_l2_q;
  logic write_accept;
  logic [WORDS_W-1:0] written_q;
  logic [WORDS_W-1:0] tile_words;

  // Watch the loader's writes on multi-level jobs
  assign enable = job.par.levels != 2'd1;
  assign three_levels = job.par.levels == 2'd3;
  assign flush = job.start || job.abort;
  assign accept = enable && !flush && frame_wr.req_valid && frame_wr.req_ready && frame_wr.req_we;
  assign accept_sel = frame_wr.req_addr[FRAME_ADDR_W+:2];
  assign accept_word = frame_wr.req_addr[FRAME_ADDR_W-1:0];

  // Keep the tile's mask
  // The mask plane arrives before the frames, so its writes never meet the reads.
  assign mask_write = accept && job.job.mask_en && accept_sel == SEL_MASK;
  assign mask_read = accept && job.job.mask_en && accept_sel != SEL_MASK && accept_word[1:0] == '0;

  dof_sp_ram #(
      .DEPTH(MASK_WORDS),
      .WIDTH(MASK_WORD_PX)
  ) u_mask (
      .clk  (clk),
      .en   (mask_write || mask_read),
      .we   (mask_write),
      .addr (mask_write ? accept_word[MASK_ADDR_W-1:0] : accept_word[FRAME_ADDR_W-1:2]),
      .wdata(frame_wr.req_wdata[MASK_WORD_PX-1:0]),
      .rdata(mask_rdata)
  );

  // Take each frame word
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= accept && accept_sel != SEL_MASK;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && accept_sel != SEL_MASK) begin
      word_frame_q  <= accept_sel;
      word_addr_q   <= accept_word;
      word_sample_q <= frame_wr.req_wdata;
    end
  end

  // Flag masked and saturated pixels
  always_comb begin
    for (int pixel = 0; pixel < FRAME_WORD_PX; pixel++) begin
      logic [SAMPLE_W-1:0] sample;
      sample = word_sample_q[pixel];
      word_masked[pixel] = job.job.mask_en && !mask_rdata[FRAME_WORD_PX*word_addr_q[1:0]+pixel];
      if (job.par.depth12) begin
        word_saturated[pixel] = job.par.sat12 != '0 && sample >= job.par.sat12;
      end else begin
        word_saturated[pixel] = job.par.sat8 != '0 && sample[SAMPLE_W-1:SAMPLE_W-8] >= job.par.sat8;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      l0_valid_q <= 1'b0;
    end else begin
      l0_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      l0_frame_q  <= word_frame_q;
      l0_row_q    <= word_addr_q[FRAME_ADDR_W-1:WORD_COL_W];
      l0_group_q  <= word_addr_q[WORD_COL_W-1:0];
      l0_sample_q <= word_sample_q;
      l0_bad_q    <= word_masked | word_saturated;
    end
  end

  // Decimate L0 to L1
  dof_pyr_level #(
      .IN_PX  (FRAME_WORD_PX),
      .IN_COLS(TILE_W),
      .IN_ROWS(TILE_H)
  ) u_l1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (l0_valid_q),
      .in_frame  (l0_frame_q),
      .in_row    (l0_row_q),
      .in_group  (l0_group_q),
      .in_sample (l0_sample_q),
      .in_bad    (l0_bad_q),
      .out_valid (l1_valid),
      .out_frame (l1_frame),
      .out_row   (l1_row),
      .out_group (l1_group),
      .out_sample(l1_sample),
      .out_bad   (l1_bad),
      .busy      (l1_busy)
  );

  // Decimate L1 to L2
  dof_pyr_level #(
      .IN_PX  (L1_GROUP_PX),
      .IN_COLS(L1_W),
      .IN_ROWS(L1_H)
  ) u_l2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (l1_valid && three_levels),
      .in_frame  (l1_frame),
      .in_row    (l1_row),
      .in_group  (l1_group),
      .in_sample (l1_sample),
      .in_bad    (l1_bad),
      .out_valid (l2_valid),
      .out_frame (l2_frame),
      .out_row   (l2_row),
      .out_group (l2_group),
      .out_sample(l2_sample),
      .out_bad   (l2_bad),
      .busy      (l2_busy)
  );

  // Follow the tile's bank
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tile_active_q <= 1'b0;
    end else if (word_valid_q) begin
      tile_active_q <= 1'b1;
    end else if (planes_done) begin
      tile_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && accept_sel != SEL_MASK) begin
      bank_q <= frame_wr.req_addr[FRAME_ADDR_W+2];
    end
  end

  // Pack L1 groups into words
  always_ff @(posedge clk) begin
    if (l1_valid) begin
      for (int pixel = 0; pixel < L1_GROUP_PX; pixel++) begin
        l1_parts_q[0][pixel] <= {l1_bad[pixel], l1_sample[pixel]};
      end
    end
  end

  always_comb begin
    l1_entry = '0;
    l1_entry.bank = bank_q;
    l1_entry.frame = l1_frame;
    l1_entry.word = CFRAME_ADDR_W'({l1_row, l1_group[GROUP_W-1:$clog2(L1_PARTS)]});
    for (int pixel = 0; pixel < L1_GROUP_PX; pixel++) begin
      l1_entry.pixels[pixel] = l1_parts_q[0][pixel];
      l1_entry.pixels[L1_GROUP_PX+pixel] = {l1_bad[pixel], l1_sample[pixel]};
    end
  end

  assign l1_push = l1_valid && l1_group[0];

  // Pack L2 groups into words
  always_ff @(posedge clk) begin
    if (l2_valid) begin
      for (int part = L2_PARTS - 2; part > 0; part--) begin
        l2_parts_q[part] <= l2_parts_q[part-1];
      end
      for (int pixel = 0; pixel < L2_GROUP_PX; pixel++) begin
        l2_parts_q[0][pixel] <= {l2_bad[pixel], l2_sample[pixel]};
      end
    end
  end

  always_comb begin
    l2_entry = '0;
    l2_entry.bank = bank_q;
    l2_entry.frame = l2_frame;
    l2_entry.word = CFRAME_ADDR_W'(CFRAME_L2_BASE) +
        CFRAME_ADDR_W'({l2_row, l2_group[GROUP_W-1:$clog2(L2_PARTS)]});
    for (int part = 0; part < L2_PARTS - 1; part++) begin
      for (int pixel = 0; pixel < L2_GROUP_PX; pixel++) begin
        l2_entry.pixels[(L2_PARTS-2-part)*L2_GROUP_PX+pixel] = l2_parts_q[part][pixel];
      end
    end
    for (int pixel = 0; pixel < L2_GROUP_PX; pixel++) begin
      l2_entry.pixels[(L2_PARTS-1)*L2_GROUP_PX+pixel] = {l2_bad[pixel], l2_sample[pixel]};
    end
  end

  assign l2_push = l2_valid && l2_group[1:0] == 2'(L2_PARTS - 1);

  // Queue the words for the bank
  // The bank port takes a word every cycle while the loader fills the bank, and the two levels
  // together make at most three words in four cycles, so the queues never fill.
  dof_fifo #(
      .WIDTH($bits(coarse_t)),
      .DEPTH(QUEUE_ENTRIES)
  ) u_l1_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (l1_push),
      .in_ready (l1_push_ready),
      .in_data  (l1_entry),
      .out_valid(l1_pop_valid),
      .out_ready(coarse_wr.req_ready && !select_l2),
      .out_data (l1_pop),
      .count    (l1_count)
  );

  dof_fifo #(
      .WIDTH($bits(coarse_t)),
      .DEPTH(QUEUE_ENTRIES)
  ) u_l2_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (l2_push),
      .in_ready (l2_push_ready),
      .in_data  (l2_entry),
      .out_valid(l2_pop_valid),
      .out_ready(coarse_wr.req_ready && select_l2),
      .out_data (l2_pop),
      .count    (l2_count)
  );

  // Prefer L2 words, but keep a refused word on the port until it is taken
  assign select_l2 = hold_q ? hold_l2_q : l2_pop_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= coarse_wr.req_valid && !coarse_wr.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    hold_l2_q <= select_l2;
  end

  assign write_entry = select_l2 ? l2_pop : l1_pop;
  assign coarse_wr.req_valid = l1_pop_valid || l2_pop_valid;
  assign coarse_wr.req_we = 1'b1;
  assign coarse_wr.req_addr = {write_entry.bank, write_entry.frame, write_entry.word};
  assign coarse_wr.req_wdata = write_entry.pixels;

  // Count the tile's words and report the planes complete
  assign write_accept = coarse_wr.req_valid && coarse_wr.req_ready;
  assign tile_words = WORDS_W'(three_levels ? L1_TILE_WORDS + L2_TILE_WORDS : L1_TILE_WORDS);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      written_q   <= '0;
      planes_done <= 1'b0;
    end else begin
      planes_done <= 1'b0;
      if (write_accept) begin
        if (written_q == tile_words - WORDS_W'(1)) begin
          written_q   <= '0;
          planes_done <= 1'b1;
        end else begin
          written_q <= written_q + WORDS_W'(1);
        end
      end
    end
  end

  assign job.pyr_idle = !(word_valid_q || l0_valid_q || l1_busy || l2_busy || tile_active_q ||
                          l1_count != '0 || l2_count != '0 || planes_done);

`ifndef SYNTHESIS
  // Check that no coarse word is lost
  assert property (@(posedge clk) disable iff (!rst_n) l1_push |-> l1_push_ready)
  else $error("dof_pyr: L1 word queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) l2_push |-> l2_push_ready)
  else $error("dof_pyr: L2 word queue overflow");
`endif

endmodule
