// Frame reader of the solver's tile bank

module dof_tmem_reader
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                abort,
    input logic                depth12,
    input logic                mask_en,
    input logic [         7:0] sat8,
    input logic [SAMPLE_W-1:0] sat12,

    dof_pass_if.unit pass,

    output logic                                      read_en,
    output logic                                      read_bank,
    output logic [FRAME_ADDR_W-1:0]                   read_word,
    output logic [ MASK_ADDR_W-1:0]                   read_mask_word,
    input  logic [             2:0][FRAME_WORD_W-1:0] read_frames,
    input  logic [MASK_WORD_PX-1:0]                   read_mask,

    dof_stream_if.src frame,

    output logic busy
);

  localparam int unsigned WORD_COLS = TILE_W / FRAME_WORD_PX;
  localparam int unsigned WORD_COL_W = $clog2(WORD_COLS);
  localparam int unsigned PAIRS_PER_WORD = FRAME_WORD_PX / LANES;
  localparam int unsigned PAIR_W = $clog2(PAIRS_PER_WORD);
  localparam int unsigned MASK_PER_FRAME_WORD = MASK_WORD_PX / FRAME_WORD_PX;
  localparam int unsigned MASK_SUB_W = $clog2(MASK_PER_FRAME_WORD);
  localparam logic [WORD_COL_W-1:0] LAST_WORD_COL = WORD_COL_W'(WORD_COLS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_H - 1);
  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(PAIRS_PER_WORD - 1);
  localparam int unsigned ENTRIES = 2;

  // Staged word of the three frames
  typedef struct packed {
    logic [2:0][FRAME_WORD_W-1:0] frames;
    logic [FRAME_WORD_PX-1:0] mask;
    logic [ROW_W-1:0] row;
    logic [WORD_COL_W-1:0] word_col;
  } entry_t;

  logic start_read;
  logic issuing_q;
  logic bank_q;
  logic [ROW_W-1:0] issue_row_q;
  logic [WORD_COL_W-1:0] issue_col_q;
  logic issue;

  logic inflight_q;
  logic [ROW_W-1:0] inflight_row_q;
  logic [WORD_COL_W-1:0] inflight_col_q;

  entry_t entry_q[ENTRIES];
  logic [1:0] count_q;
  logic write_pointer_q;
  logic read_pointer_q;
  logic [PAIR_W-1:0] pair_q;
  logic load;
  logic pop;
  entry_t head;
  frame_beat_t beat;

  logic [MASK_SUB_W-1:0] inflight_sub;

  assign start_read = pass.start && !abort && pass.pass.level == 2'd0 &&
      (pass.pass.kind == PASS_FUSED || pass.pass.kind == PASS_MEASURE ||
       pass.pass.kind == PASS_GRAD);

  // Issue word reads
  // A word feeds four beats, so one read in four cycles keeps the stream full. Reads are issued
  // only into free entries because the arrays cannot hold a response.
  assign issue = issuing_q && (32'(count_q) + 32'(inflight_q)) < ENTRIES;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      issuing_q <= 1'b0;
      bank_q <= 1'b0;
      issue_row_q <= '0;
      issue_col_q <= '0;
    end else if (start_read) begin
      issuing_q <= 1'b1;
      bank_q <= pass.pass.bank;
      issue_row_q <= '0;
      issue_col_q <= '0;
    end else if (issue) begin
      issue_col_q <= issue_col_q + WORD_COL_W'(1);
      if (issue_col_q == LAST_WORD_COL) begin
        issue_row_q <= issue_row_q + ROW_W'(1);
        if (issue_row_q == LAST_ROW) begin
          issuing_q <= 1'b0;
        end
      end
    end
  end

  assign read_en = issue;
  assign read_bank = bank_q;
  assign read_word = FRAME_ADDR_W'({issue_row_q, issue_col_q});
  assign read_mask_word = MASK_ADDR_W'({issue_row_q, issue_col_q[WORD_COL_W-1:MASK_SUB_W]});

  // Follow the read through the array
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      inflight_row_q <= issue_row_q;
      inflight_col_q <= issue_col_q;
    end
  end

  assign inflight_sub = inflight_col_q[MASK_SUB_W-1:0];

  // Stage the words
  always_ff @(posedge clk) begin
    if (inflight_q) begin
      entry_q[write_pointer_q].frames <= read_frames;
      entry_q[write_pointer_q].mask <= read_mask[FRAME_WORD_PX*inflight_sub+:FRAME_WORD_PX];
      entry_q[write_pointer_q].row <= inflight_row_q;
      entry_q[write_pointer_q].word_col <= inflight_col_q;
    end
  end

  assign load = count_q != '0 && (!frame.valid || frame.ready);
  assign pop  = load && pair_q == LAST_PAIR;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      count_q <= '0;
      write_pointer_q <= 1'b0;
      read_pointer_q <= 1'b0;
      pair_q <= '0;
    end else begin
      count_q <= count_q + 2'(inflight_q) - 2'(pop);
      if (inflight_q) begin
        write_pointer_q <= !write_pointer_q;
      end
      if (pop) begin
        read_pointer_q <= !read_pointer_q;
      end
      if (load) begin
        pair_q <= pair_q + PAIR_W'(1);
      end
    end
  end

  assign head = entry_q[read_pointer_q];

  // Form the beat
  always_comb begin
    beat = '0;
    beat.row = head.row;
    beat.col = COL_W'({head.word_col, pair_q, 1'b0});
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SAMPLE_W-1:0] sample;
      logic masked;
      masked = mask_en && !head.mask[LANES*pair_q+lane];
      for (int sel = 0; sel < 3; sel++) begin
        sample = head.frames[sel][SAMPLE_W*(LANES*pair_q+lane)+:SAMPLE_W];
        if (depth12) begin
          beat.bad[lane][sel] = masked || (sat12 != '0 && sample >= sat12);
        end else begin
          beat.bad[lane][sel] = masked || (sat8 != '0 && sample[SAMPLE_W-1:SAMPLE_W-8] >= sat8);
        end
      end
      beat.prev[lane] = head.frames[0][SAMPLE_W*(LANES*pair_q+lane)+:SAMPLE_W];
      beat.cur[lane]  = head.frames[1][SAMPLE_W*(LANES*pair_q+lane)+:SAMPLE_W];
      beat.next[lane] = head.frames[2][SAMPLE_W*(LANES*pair_q+lane)+:SAMPLE_W];
    end
    beat.eol = head.word_col == LAST_WORD_COL && pair_q == LAST_PAIR;
    beat.eop = beat.eol && head.row == LAST_ROW;
  end

  // Register the stream
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      frame.valid <= 1'b0;
    end else if (!frame.valid || frame.ready) begin
      frame.valid <= count_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      frame.data <= beat;
    end
  end

  assign busy = issuing_q || inflight_q || count_q != '0 || frame.valid;

endmodule
