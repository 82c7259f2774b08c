// Forward-backward check ring

module dof_out_fbring
  import dof_pkg::*;
#(
    parameter int unsigned RING_ROWS = 38
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  abort,
    input logic                  start,
    input logic                  fb_en,
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic [AXI_ADDR_W-1:0] prior_base,
    input logic [  STRIDE_W-1:0] flow_stride,

    dof_stream_if.src check_cmd,
    dof_stream_if.dst check_beat,

    // Drained tile
    input logic                tile_begin,
    input logic [TILE_X_W-1:0] tile_tx,
    input logic [TILE_Y_W-1:0] tile_ty,
    input logic                tile_end,

    // Row gating
    input  logic [DIM_W-1:0] need_row,
    output logic             need_ready,
    input  logic             row_done,
    input  logic [DIM_W-1:0] done_row,

    // Tap reads
    input  logic    [LANES-1:0]              tap_read,
    input  logic    [LANES-1:0][  DIM_W-1:0] tap_x,
    input  logic    [LANES-1:0][  DIM_W-1:0] tap_y,
    output fb_tap_t [LANES-1:0][FB_TAPS-1:0] tap_data,

    // Check reads of the drained tile
    output logic tile_beats_done,
    output logic tile_read_err,
    output logic idle
);

  localparam int unsigned HALF_W = $clog2(RING_ROWS / 2);
  localparam int unsigned SLOT_W = HALF_W + 1;
  localparam int unsigned PAIRS = TILE_W / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned RING_COL_W = PAIR_W + 1;
  localparam int unsigned WORDS = PAIRS / 2;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BANK_DEPTH = (RING_ROWS / 2) * WORDS;
  localparam int unsigned BANK_ADDR_W = HALF_W + WORD_W;
  localparam int unsigned HELD_W = $clog2(RING_ROWS + 1);
  localparam int unsigned INDEX_W = $clog2(TILE_H);
  localparam int unsigned CONTEXTS = 2;
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(RING_ROWS - 1);
  localparam logic [HELD_W-1:0] HELD_FULL = HELD_W'(RING_ROWS);
  // rows below an output row that its taps can reach
  localparam logic [DIM_W:0] NEED_REACH = (DIM_W + 1)'(HALO + 1);

  // Tap codes
  // u = -32768 marks a tap without a prior value, and v then tells a failed beat (1) from a
  // record with conf 0 (0). A prior u of -32768 is kept as -32767.
  localparam logic signed [FLOW_W-1:0] CODE_NO_VALUE = {1'b1, {(FLOW_W - 1) {1'b0}}};
  localparam logic signed [FLOW_W-1:0] CODE_NEAREST = CODE_NO_VALUE + FLOW_W'(1);
  localparam logic signed [FLOW_W-1:0] CODE_CONF_ZERO = '0;
  localparam logic signed [FLOW_W-1:0] CODE_FAILED = FLOW_W'(1);

  typedef struct packed {
    logic signed [FLOW_W-1:0] v;
    logic signed [FLOW_W-1:0] u;
  } tap_code_t;

  localparam int unsigned WORD_BITS = 2 * $bits(tap_code_t);

  if (RING_ROWS % 2 != 0 || RING_ROWS < 38) begin : g_ring_rows_check
    $error("dof_out_fbring: RING_ROWS must be even and at least 38");
  end

  // Fetcher
  logic                                          fetch_context;
  logic                                          fetch_idle;
  logic                                          allocate;
  logic                                          issue;
  logic        [      DIM_W-1:0]                 first_row;
  logic        [    INDEX_W-1:0]                 last_index;
  logic        [      DIM_W-1:0]                 first_col;
  logic        [     SLOT_W-1:0]                 fetch_slot;
  logic        [     HELD_W-1:0]                 slots_used;

  // Tile contexts
  logic        [   CONTEXTS-1:0]                 context_valid;
  logic        [   CONTEXTS-1:0][   INDEX_W-1:0] context_last_index;
  logic        [   CONTEXTS-1:0][     DIM_W-1:0] context_col_base;
  logic        [   CONTEXTS-1:0][     DIM_W-1:0] context_next_row;
  logic        [   CONTEXTS-1:0]                 context_complete;
  logic        [   CONTEXTS-1:0]                 context_err;
  logic        [   CONTEXTS-1:0][     DIM_W-1:0] context_ref_row;
  logic        [   CONTEXTS-1:0][    SLOT_W-1:0] context_ref_slot;
  logic        [   CONTEXTS-1:0][    HELD_W-1:0] context_held;

  // Drained tile and row release
  logic                                          drain_context;
  logic                                          drain_taken;
  logic                                          unused_tile;
  logic                                          release_armed;
  logic signed [        DIM_W:0]                 release_bound;
  logic                                          release_step;

  // Fill
  logic                                          fill_context;
  logic        [     SLOT_W-1:0]                 fill_slot;
  logic        [     PAIR_W-1:0]                 fill_pair;
  logic        [    INDEX_W-1:0]                 fill_index;
  logic                                          fill_take;
  logic                                          fill_tile_last;
  record_t     [            1:0]                 fill_records;
  logic                                          write_valid;
  logic                                          write_context;
  logic        [BANK_ADDR_W-1:0]                 write_addr;
  logic                                          write_parity;
  logic                                          write_pair_parity;
  logic                                          write_row_end;
  logic                                          write_tile_end;
  logic                                          write_err;
  tap_code_t   [            1:0]                 write_codes;

  // Tap pipeline
  logic        [      LANES-1:0]                 offset_valid;
  logic        [      LANES-1:0][    SLOT_W-1:0] offset_row;
  logic        [      LANES-1:0][RING_COL_W-1:0] offset_col;
  logic        [      LANES-1:0][    SLOT_W-1:0] offset_ref_slot;
  logic        [      LANES-1:0][    SLOT_W-1:0] slot_upper;
  logic        [      LANES-1:0][    HALF_W-1:0] half_lower;
  logic        [      LANES-1:0][    PAIR_W-1:0] pair_left;
  logic        [      LANES-1:0][    PAIR_W-1:0] pair_right;
  logic        [      LANES-1:0]                 select_row;
  logic        [      LANES-1:0]                 select_pair;
  logic        [      LANES-1:0]                 select_half;
  tap_code_t   [      LANES-1:0][   FB_TAPS-1:0] read_codes;

  // Bank ports by lane, row parity and pair parity
  logic        [BANK_ADDR_W-1:0]                 bank_raddr         [LANES][2][2];
  tap_code_t   [            1:0]                 bank_rdata         [LANES][2][2];

  // Fetch the window rows
  dof_out_fbfetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .start        (start),
      .fb_en        (fb_en),
      .width        (width),
      .height       (height),
      .prior_base   (prior_base),
      .flow_stride  (flow_stride),
      .check_cmd    (check_cmd),
      .fetch_context(fetch_context),
      .context_free (!context_valid[fetch_context]),
      .slot_free    (slots_used < HELD_FULL),
      .allocate     (allocate),
      .first_row    (first_row),
      .last_index   (last_index),
      .first_col    (first_col),
      .issue        (issue),
      .idle         (fetch_idle)
  );

  // Give each issued row the next slot
  assign slots_used = context_held[0] + context_held[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_slot <= '0;
    end else if (abort || start) begin
      fetch_slot <= '0;
    end else if (issue) begin
      fetch_slot <= (fetch_slot == SLOT_LAST) ? '0 : fetch_slot + SLOT_W'(1);
    end
  end

  // Take every check beat
  // The ring reserved the row before its command was issued, so a beat never waits.
  assign check_beat.ready = 1'b1;
  assign fill_take = check_beat.valid && context_valid[fill_context] && !abort;
  assign fill_tile_last = fill_index == context_last_index[fill_context];

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      fill_records[half] = check_beat.data.data[half*REC_W+:REC_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_context <= 1'b0;
      fill_slot <= '0;
      fill_pair <= '0;
      fill_index <= '0;
      write_valid <= 1'b0;
      write_context <= 1'b0;
      write_addr <= '0;
      write_parity <= 1'b0;
      write_pair_parity <= 1'b0;
      write_row_end <= 1'b0;
      write_tile_end <= 1'b0;
      write_err <= 1'b0;
      write_codes <= '0;
    end else begin
      write_valid <= fill_take;
      if (fill_take) begin
        write_context <= fill_context;
        write_addr <= {fill_slot[SLOT_W-1:1], fill_pair[PAIR_W-1:1]};
        write_parity <= fill_slot[0];
        write_pair_parity <= fill_pair[0];
        write_row_end <= check_beat.data.row_last;
        write_tile_end <= check_beat.data.row_last && fill_tile_last;
        write_err <= check_beat.data.err;

        // Code both records of the beat
        for (int half = 0; half < 2; half++) begin
          if (check_beat.data.err) begin
            write_codes[half] <= '{v: CODE_FAILED, u: CODE_NO_VALUE};
          end else if (fill_records[half].conf == '0) begin
            write_codes[half] <= '{v: CODE_CONF_ZERO, u: CODE_NO_VALUE};
          end else if (fill_records[half].u == CODE_NO_VALUE) begin
            write_codes[half] <= '{v: fill_records[half].v, u: CODE_NEAREST};
          end else begin
            write_codes[half] <= '{v: fill_records[half].v, u: fill_records[half].u};
          end
        end

        // Step to the next beat, row and tile
        if (check_beat.data.row_last) begin
          fill_pair <= '0;
          fill_slot <= (fill_slot == SLOT_LAST) ? '0 : fill_slot + SLOT_W'(1);
          if (fill_tile_last) begin
            fill_index   <= '0;
            fill_context <= !fill_context;
          end else begin
            fill_index <= fill_index + INDEX_W'(1);
          end
        end else begin
          fill_pair <= fill_pair + PAIR_W'(1);
        end
      end

      // Restart the fill with the job
      if (abort || start) begin
        write_valid <= 1'b0;
        fill_context <= 1'b0;
        fill_slot <= '0;
        fill_pair <= '0;
        fill_index <= '0;
      end
    end
  end

  // Release the rows that the drain no longer needs, one a cycle
  assign release_step = release_armed && context_valid[drain_context] &&
      context_held[drain_context] != '0 &&
      $signed(
      {1'b0, context_ref_row[drain_context]}
  ) <= release_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_context <= 1'b0;
      drain_taken   <= 1'b0;
      release_armed <= 1'b0;
      release_bound <= '0;
    end else begin
      if (tile_begin) begin
        drain_taken <= 1'b1;
      end
      if (row_done) begin
        release_armed <= 1'b1;
        release_bound <= $signed({1'b0, done_row}) - $signed((DIM_W + 1)'(HALO));
      end
      if (tile_end) begin
        drain_context <= !drain_context;
        drain_taken   <= 1'b0;
        release_armed <= 1'b0;
      end
      if (abort || start) begin
        drain_context <= 1'b0;
        drain_taken   <= 1'b0;
        release_armed <= 1'b0;
      end
    end
  end

  // Keep the state of the drained and the fetched tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_valid <= '0;
      context_last_index <= '0;
      context_col_base <= '0;
      context_next_row <= '0;
      context_complete <= '0;
      context_err <= '0;
      context_ref_row <= '0;
      context_ref_slot <= '0;
      context_held <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        context_held[index] <= context_held[index] +
            HELD_W'(issue && fetch_context == index[0]) -
            HELD_W'(release_step && drain_context == index[0]);
      end

      // Open the fetched tile
      if (allocate) begin
        context_valid[fetch_context] <= 1'b1;
        context_last_index[fetch_context] <= last_index;
        context_col_base[fetch_context] <= first_col;
        context_next_row[fetch_context] <= first_row;
        context_complete[fetch_context] <= 1'b0;
        context_err[fetch_context] <= 1'b0;
        context_ref_row[fetch_context] <= first_row;
        context_ref_slot[fetch_context] <= fetch_slot;
        context_held[fetch_context] <= '0;
      end

      // Count the rows written
      if (write_valid) begin
        if (write_err) begin
          context_err[write_context] <= 1'b1;
        end
        if (write_row_end) begin
          context_next_row[write_context] <= context_next_row[write_context] + DIM_W'(1);
        end
        if (write_tile_end) begin
          context_complete[write_context] <= 1'b1;
        end
      end

      if (release_step) begin
        context_ref_row[drain_context] <= context_ref_row[drain_context] + DIM_W'(1);
        context_ref_slot[drain_context] <= (context_ref_slot[drain_context] == SLOT_LAST) ?
            '0 : context_ref_slot[drain_context] + SLOT_W'(1);
      end

      // Free every row of the drained tile at its end
      if (tile_end) begin
        context_valid[drain_context] <= 1'b0;
        context_held[drain_context]  <= '0;
      end

      if (abort) begin
        context_valid <= '0;
        context_held  <= '0;
      end
    end
  end

  // Gate the drain's rows
  // The drained tile is always the ring's next tile, which the bound checker asserts, so its
  // position is not used here.
  assign unused_tile = ^{tile_tx, tile_ty};
  assign need_ready = drain_taken && context_valid[drain_context] && (context_complete[drain_context] ||
      {1'b0, need_row} + NEED_REACH < {1'b0, context_next_row[drain_context]});
  assign tile_beats_done = context_valid[drain_context] && context_complete[drain_context];
  assign tile_read_err = context_err[drain_context];

  // Find each tap's ring row and column
  // A row outside the ring maps to the reference row, because such a tap carries no weight.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_valid <= '0;
      offset_row <= '0;
      offset_col <= '0;
      offset_ref_slot <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        logic [DIM_W:0] row_offset;
        row_offset = {1'b0, tap_y[lane]} - {1'b0, context_ref_row[drain_context]};
        offset_valid[lane] <= tap_read[lane];
        offset_row[lane] <= (row_offset < (DIM_W + 1)'(RING_ROWS)) ? SLOT_W'(row_offset) : '0;
        offset_col[lane] <= RING_COL_W'(tap_x[lane] - context_col_base[drain_context]);
        offset_ref_slot[lane] <= context_ref_slot[drain_context];
      end
    end
  end

  // Address the four banks of each lane
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      logic [SLOT_W:0] slot_sum;
      slot_sum = {1'b0, offset_ref_slot[lane]} + {1'b0, offset_row[lane]};
      slot_upper[lane] = (slot_sum > {1'b0, SLOT_LAST}) ?
          SLOT_W'(slot_sum - (SLOT_W + 1)'(RING_ROWS)) : SLOT_W'(slot_sum);

      // Step the lower row to the next word where it crosses one
      half_lower[lane] = slot_upper[lane][SLOT_W-1:1];
      if (slot_upper[lane] == SLOT_LAST) begin
        half_lower[lane] = '0;
      end else if (slot_upper[lane][0]) begin
        half_lower[lane] = slot_upper[lane][SLOT_W-1:1] + HALF_W'(1);
      end

      // Take the left pair and the next pair from banks of opposite pair parity
      pair_left[lane]  = offset_col[lane][RING_COL_W-1:1];
      pair_right[lane] = pair_left[lane] + PAIR_W'(1);

      for (int row_parity = 0; row_parity < 2; row_parity++) begin
        for (int pair_parity = 0; pair_parity < 2; pair_parity++) begin
          bank_raddr[lane][row_parity][pair_parity] = {
            (slot_upper[lane][0] == row_parity[0]) ? slot_upper[lane][SLOT_W-1:1] : half_lower[lane],
            (pair_left[lane][0] == pair_parity[0]) ? pair_left[lane][PAIR_W-1:1] : pair_right[lane][PAIR_W-1:1]
          };
        end
      end
    end
  end

  // Hold one copy of the ring per lane in four banks
  // A bank word holds the even and the odd column of one beat, so every write fills a whole word.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar row_parity = 0; row_parity < 2; row_parity++) begin : g_row_parity
      for (genvar pair_parity = 0; pair_parity < 2; pair_parity++) begin : g_pair_parity
        dof_rf_1r1w #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(WORD_BITS)
        ) u_bank (
            .clk(clk),
            .we   (write_valid && write_parity == 1'(row_parity) &&
                   write_pair_parity == 1'(pair_parity)),
            .waddr(write_addr),
            .wdata(write_codes),
            .re(offset_valid[lane]),
            .raddr(bank_raddr[lane][row_parity][pair_parity]),
            .rdata(bank_rdata[lane][row_parity][pair_parity])
        );
      end
    end
  end

  // Pick each tap's code from the bank words
  // A tap in an even column shares its word with the tap to its right.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_row  <= '0;
      select_pair <= '0;
      select_half <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        select_row[lane]  <= slot_upper[lane][0];
        select_pair[lane] <= pair_left[lane][0];
        select_half[lane] <= offset_col[lane][0];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int row = 0; row < 2; row++) begin
        logic row_parity;
        row_parity = select_row[lane] ^ row[0];
        read_codes[lane][2*row] = bank_rdata[lane][row_parity][select_pair[lane]][select_half[lane]];
        read_codes[lane][2*row+1] = select_half[lane] ?
            bank_rdata[lane][row_parity][!select_pair[lane]][0] :
            bank_rdata[lane][row_parity][select_pair[lane]][1];
      end
    end
  end

  // Decode the taps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_data <= '0;
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int tap = 0; tap < int'(FB_TAPS); tap++) begin
          if (read_codes[lane][tap].u == CODE_NO_VALUE) begin
            tap_data[lane][tap] <= '{
                err: read_codes[lane][tap].v == CODE_FAILED,
                valid: 1'b0,
                v: '0,
                u: '0
            };
          end else begin
            tap_data[lane][tap] <= '{
                err: 1'b0,
                valid: 1'b1,
                v: read_codes[lane][tap].v,
                u: read_codes[lane][tap].u
            };
          end
        end
      end
    end
  end

  assign idle = fetch_idle && context_valid == '0 && !write_valid;

endmodule
