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

    output logic                                        read_coarse,
    output logic [CFRAME_ADDR_W-1:0]                    read_coarse_word,
    input  logic [              2:0][CFRAME_WORD_W-1:0] read_coarse_frames,

    dof_stream_if.src words,

    output logic busy
);

  localparam int unsigned FRAMES = 3;
  localparam int unsigned WORD_COLS = TILE_W / FRAME_WORD_PX;
  localparam int unsigned WORD_COL_W = $clog2(WORD_COLS);
  localparam int unsigned MASK_PER_FRAME_WORD = MASK_WORD_PX / FRAME_WORD_PX;
  localparam int unsigned MASK_SUB_W = $clog2(MASK_PER_FRAME_WORD);
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned POINTER_W = $clog2(ENTRIES);
  localparam int unsigned FILL_W = POINTER_W + 1;

  logic start_read;
  logic [1:0] level;
  logic issuing_q;
  logic bank_q;
  logic coarse_q;
  logic [ROW_W-1:0] issue_row_q;
  logic [WORD_COL_W-1:0] issue_col_q;
  logic [FRAME_ADDR_W-1:0] issue_word_q;
  logic [WORD_COL_W-1:0] last_col_q;
  logic [ROW_W-1:0] last_row_q;
  logic issue;

  logic [READ_LATENCY-1:0] inflight_q;
  logic [READ_LATENCY-1:0][ROW_W-1:0] inflight_row_q;
  logic [READ_LATENCY-1:0][WORD_COL_W-1:0] inflight_col_q;
  logic [READ_LATENCY-1:0][MASK_SUB_W-1:0] inflight_sub_q;
  logic [READ_LATENCY-1:0] inflight_eol_q;
  logic [READ_LATENCY-1:0] inflight_eop_q;
  logic answer_valid;
  logic [FILL_W-1:0] inflight_count;

  frame_word_t entry_q[ENTRIES];
  frame_word_t answer;
  logic [FILL_W-1:0] count_q;
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic pop;

  // Start on every pass that computes gradients
  assign start_read = pass.start && !abort &&
      (pass.pass.kind == PASS_FUSED || pass.pass.kind == PASS_MEASURE);
  assign level = pass.pass.level;

  // Issue word reads
  // Reads are issued only into free entries because the arrays cannot hold a response. Two reads
  // are in flight and one entry is draining at full rate, so four entries keep one word a cycle.
  always_comb begin
    inflight_count = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      inflight_count = inflight_count + FILL_W'(inflight_q[stage]);
    end
  end

  // Issue nothing in the first abort cycle, whose read the cleared tracking would not count
  assign issue = issuing_q && !abort && (32'(count_q) + 32'(inflight_count)) < ENTRIES;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      issuing_q <= 1'b0;
      bank_q <= 1'b0;
      coarse_q <= 1'b0;
      issue_row_q <= '0;
      issue_col_q <= '0;
      issue_word_q <= '0;
      last_col_q <= '0;
      last_row_q <= '0;
    end else if (start_read) begin
      issuing_q <= 1'b1;
      bank_q <= pass.pass.bank;
      coarse_q <= level != 2'd0;
      issue_row_q <= '0;
      issue_col_q <= '0;
      issue_word_q <= (level == 2'd2) ? FRAME_ADDR_W'(CFRAME_L2_BASE) : '0;
      last_col_q <= WORD_COL_W'((WORD_COLS >> level) - 1);
      last_row_q <= ROW_W'((TILE_H >> level) - 1);
    end else if (issue) begin
      issue_word_q <= issue_word_q + FRAME_ADDR_W'(1);
      issue_col_q  <= issue_col_q + WORD_COL_W'(1);
      if (issue_col_q == last_col_q) begin
        issue_col_q <= '0;
        issue_row_q <= issue_row_q + ROW_W'(1);
        if (issue_row_q == last_row_q) begin
          issuing_q <= 1'b0;
        end
      end
    end
  end

  assign read_en = issue;
  assign read_bank = bank_q;
  assign read_word = issue_word_q;
  assign read_mask_word = MASK_ADDR_W'(issue_word_q >> MASK_SUB_W);
  assign read_coarse = issue && coarse_q;
  assign read_coarse_word = CFRAME_ADDR_W'(issue_word_q);

  // Follow the read through the array
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= {inflight_q[READ_LATENCY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      inflight_row_q[0] <= issue_row_q;
      inflight_col_q[0] <= issue_col_q;
      inflight_sub_q[0] <= issue_word_q[MASK_SUB_W-1:0];
      inflight_eol_q[0] <= issue_col_q == last_col_q;
      inflight_eop_q[0] <= issue_col_q == last_col_q && issue_row_q == last_row_q;
    end
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      if (inflight_q[stage-1]) begin
        inflight_row_q[stage] <= inflight_row_q[stage-1];
        inflight_col_q[stage] <= inflight_col_q[stage-1];
        inflight_sub_q[stage] <= inflight_sub_q[stage-1];
        inflight_eol_q[stage] <= inflight_eol_q[stage-1];
        inflight_eop_q[stage] <= inflight_eop_q[stage-1];
      end
    end
  end

  assign answer_valid = inflight_q[READ_LATENCY-1];

  // Form the word with its flags
  always_comb begin
    answer = '0;
    answer.row = inflight_row_q[READ_LATENCY-1];
    answer.col = COL_W'({inflight_col_q[READ_LATENCY-1], 3'b000});
    answer.eol = inflight_eol_q[READ_LATENCY-1];
    answer.eop = inflight_eop_q[READ_LATENCY-1];
    for (int frame = 0; frame < FRAMES; frame++) begin
      for (int pixel = 0; pixel < FRAME_WORD_PX; pixel++) begin
        logic [SAMPLE_W-1:0] sample;
        logic masked;
        logic saturated;
        masked = 1'b0;
        saturated = 1'b0;
        if (coarse_q) begin
          sample = read_coarse_frames[frame][CFRAME_PX_W*pixel+:SAMPLE_W];
          answer.bad[frame][pixel] = read_coarse_frames[frame][CFRAME_PX_W*pixel+SAMPLE_W];
        end else begin
          sample = read_frames[frame][SAMPLE_W*pixel+:SAMPLE_W];
          masked = mask_en && !read_mask[FRAME_WORD_PX*inflight_sub_q[READ_LATENCY-1]+pixel];
          if (depth12) begin
            saturated = sat12 != '0 && sample >= sat12;
          end else begin
            saturated = sat8 != '0 && sample[SAMPLE_W-1:SAMPLE_W-8] >= sat8;
          end
          answer.bad[frame][pixel] = masked || saturated;
        end
        answer.sample[frame][pixel] = sample;
      end
    end
  end

  // Queue the words
  always_ff @(posedge clk) begin
    if (answer_valid) begin
      entry_q[write_pointer_q] <= answer;
    end
  end

  assign pop = words.valid && words.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      count_q <= '0;
      write_pointer_q <= '0;
      read_pointer_q <= '0;
    end else begin
      count_q <= count_q + FILL_W'(answer_valid) - FILL_W'(pop);
      if (answer_valid) begin
        write_pointer_q <= write_pointer_q + POINTER_W'(1);
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + POINTER_W'(1);
      end
    end
  end

  assign words.valid = count_q != '0;
  assign words.data = entry_q[read_pointer_q];

  assign busy = issuing_q || inflight_q != '0 || count_q != '0;

endmodule
