// Record array drain and result writer

module dof_out_drain
  import dof_pkg::*;
#(
    parameter int unsigned WORD_SLOTS  = 4,
    parameter int unsigned STATS_WORDS = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        abort,
    input logic       [AXI_ADDR_W-1:0] out_base,
    input logic       [AXI_ADDR_W-1:0] stats_base,
    input logic                        stats_en,
    input logic       [  STRIDE_W-1:0] flow_stride,
    input row_owner_e [    TILE_H-1:0] owner,

    // Forward-backward check settings
    input logic                  fb_en,
    input logic                  prior_en,
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic [FB_ALPHA_W-1:0] fb_alpha,
    input logic [ FB_BETA_W-1:0] fb_beta,
    input logic [    CONF_W-1:0] fb_conf_cap,

    dof_stream_if.dst      drain_desc,
    dof_mem_port_if.client rec_drain,
    dof_stream_if.src      wr_cmd,
    dof_stream_if.src      wr_beat,

    output logic             done_valid,
    output logic [ROW_W-1:0] done_row,

    // Check ring
    output logic                                         check_begin,
    output logic             [TILE_X_W-1:0]              check_tx,
    output logic             [TILE_Y_W-1:0]              check_ty,
    output logic                                         check_end,
    output logic             [   DIM_W-1:0]              need_row,
    input  logic                                         need_ready,
    output logic                                         check_row_done,
    output logic             [   DIM_W-1:0]              check_done_row,
    output logic             [   LANES-1:0]              tap_read,
    output logic             [   LANES-1:0][  DIM_W-1:0] tap_x,
    output logic             [   LANES-1:0][  DIM_W-1:0] tap_y,
    input  fb_tap_t          [   LANES-1:0][FB_TAPS-1:0] tap_data,
    input  logic                                         check_beats_done,
    input  logic                                         check_read_err,
           dof_stream_if.src                             check_event,

    // Tile and pixel reports to the statistics
    output logic                            tile_taken,
    output logic                            tile_read_err,
    output logic                            tile_diverged,
    output logic                            tile_prior_rej,
    output logic                            tile_pass_limit,
    output logic                            pixels_sent,
    output record_t [      LANES-1:0]       pixels,
    output logic    [      LANES-1:0]       pixels_written,
    output logic    [      LANES-1:0]       pixels_unchecked,
    input  logic                            stats_busy,
    input  logic    [STATS_WORDS-1:0][31:0] stats_words,

    output logic idle
);

  localparam int unsigned WORD_PAIRS = REC_WORD_PX / LANES;
  localparam int unsigned ROW_WORDS = TILE_W / REC_WORD_PX;
  localparam int unsigned WORD_W = $clog2(ROW_WORDS);
  localparam int unsigned LANE_W = $clog2(WORD_PAIRS);
  localparam int unsigned SLOT_W = $clog2(WORD_SLOTS + 1);
  localparam int unsigned PAIR_W = COL_W - 1;
  localparam int unsigned STATS_BEATS = STATS_WORDS * 4 / AXI_BEAT_BYTES;
  localparam int unsigned STATS_BEAT_W = $clog2(STATS_BEATS);
  localparam int unsigned WORDS_PER_BEAT = STATS_WORDS / STATS_BEATS;
  localparam logic [ROW_W-1:0] ROW_COUNT = ROW_W'(TILE_H);
  localparam logic [COL_W-1:0] CORE_FIRST = COL_W'(HALO);
  localparam logic [COL_W-1:0] CORE_COL_LAST = COL_W'(HALO + CORE_W - 1);
  localparam logic [ROW_W-1:0] CORE_ROW_LAST = ROW_W'(HALO + CORE_H - 1);
  localparam logic [DIM_W-1:0] FRAME_HALO = DIM_W'(HALO);
  localparam logic [15:0] STATS_BYTES = 16'(STATS_WORDS * 4);
  localparam int unsigned SIDE_W = 2;

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_POSITION,
    STATE_ORIGIN,
    STATE_PLACE,
    STATE_TOP,
    STATE_ROW,
    STATE_READ,
    STATE_SETTLE,
    STATE_BOTTOM,
    STATE_TAIL,
    STATE_CHECK_END,
    STATE_CHECK_EVENT,
    STATE_STATS_COMMAND,
    STATE_STATS_BEATS,
    STATE_ABORT
  } state_e;

  state_e                                state;

  // Tile context
  logic       [            TILE_X_W-1:0] tile_x;
  logic       [            TILE_Y_W-1:0] tile_y;
  logic                                  last_tile;
  logic                                  read_err;
  logic       [                     3:0] tile_flags;
  logic       [               ROW_W-1:0] row_first;
  logic       [               ROW_W-1:0] row_last;
  logic       [               COL_W-1:0] col_first;
  logic       [               COL_W-1:0] col_last;
  logic       [              PAIR_W-1:0] pair_first;
  logic       [              PAIR_W-1:0] pair_last;
  logic       [              WORD_W-1:0] word_first;
  logic       [              WORD_W-1:0] word_last;
  logic                                  half_last;
  logic       [                    15:0] row_bytes;

  // Address arithmetic
  logic       [               DIM_W-1:0] tile_top;
  logic       [               DIM_W-1:0] tile_left;
  logic       [               DIM_W-1:0] frame_row;
  logic       [               DIM_W-1:0] frame_col;
  logic       [          AXI_ADDR_W-1:0] address;
  logic                                  address_place;
  logic                                  address_step;
  logic                                  address_ready;

  // Read side
  logic       [               ROW_W-1:0] row;
  logic       [              WORD_W-1:0] read_word;
  logic       [              SLOT_W-1:0] reserved;
  logic       [              SLOT_W-1:0] outstanding;
  logic                                  request_valid;
  logic       [          REC_ADDR_W-1:0] request_addr;
  logic                                  request_load;
  logic                                  request_accept;
  logic                                  request_drop;
  logic       [               ROW_W-1:0] answer_row;
  logic       [              WORD_W-1:0] answer_word;
  logic                                  answer_row_done;
  logic                                  return_valid;

  // Beat side
  logic                                  word_in_ready;
  logic                                  word_valid;
  logic                                  word_pop;
  logic       [          REC_WORD_W-1:0] word_data;
  logic       [$clog2(WORD_SLOTS+1)-1:0] word_count;
  logic                                  beats_active;
  logic       [              PAIR_W-1:0] beat_pair;
  logic       [               ROW_W-1:0] beat_row;
  logic                                  beat_load;
  logic                                  beat_row_end;
  record_t    [               LANES-1:0] word_pair;
  record_t    [               LANES-1:0] out_pair;
  logic       [        STATS_BEAT_W-1:0] stats_beat;
  logic                                  stats_load;

  // Check path
  logic                                  sample_prior;
  logic                                  unchecked_all;
  logic                                  pair_load;
  logic                                  row_start;
  logic                                  check_issue;
  logic                                  check_ready;
  logic                                  check_valid;
  logic                                  check_pop;
  logic                                  check_load;
  logic       [               DIM_W-1:0] check_row;
  logic                                  check_idle;
  logic       [               DIM_W-1:0] check_col;
  logic       [               LANES-1:0] pair_written;
  record_t    [               LANES-1:0] checked_pair;
  logic       [               LANES-1:0] checked_uncounted;
  logic       [              SIDE_W-1:0] checked_side;
  logic                                  event_valid;
  err_event_t                            event_data;
  logic       [               LANES-1:0] beat_unchecked;

  // Output registers
  logic                                  command_valid;
  wr_cmd_t                               command;
  logic                                  command_free;
  logic                                  beat_valid;
  wr_beat_t                              beat;
  logic                                  beat_free;
  logic                                  beat_pixels;
  logic                                  desc_ready;

  assign command_free = !command_valid || wr_cmd.ready;
  assign beat_free = !beat_valid || wr_beat.ready;

  // Read a word while a slot is free
  // The row is not checked here, because STATE_ROW waits for the drain to own it and the row stays
  // with the drain until its last answer.
  assign request_load = state == STATE_READ && (!request_valid || rec_drain.req_ready) &&
      reserved < SLOT_W'(WORD_SLOTS);
  assign request_accept = request_valid && rec_drain.req_ready;
  assign request_drop = abort && request_valid && !rec_drain.req_ready;
  assign answer_row_done = rec_drain.rsp_valid && answer_word == word_last;
  assign return_valid = (state == STATE_TOP || state == STATE_BOTTOM) && row != row_first &&
      row != ROW_COUNT && owner[row] == ROW_OWN_DRAIN;

  // Step the row address
  assign address_place = state == STATE_PLACE;
  assign address_step = request_load && read_word == word_last && row != row_last;

  dof_out_address u_address (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (abort),
      .base   (out_base),
      .stride (flow_stride),
      .row    (frame_row),
      .col    (frame_col),
      .place  (address_place),
      .step   (address_step),
      .address(address),
      .ready  (address_ready)
  );

  // Walk the tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      tile_x <= '0;
      tile_y <= '0;
      last_tile <= 1'b0;
      read_err <= 1'b0;
      tile_flags <= '0;
      row_bytes <= '0;
      row_first <= '0;
      row_last <= '0;
      col_first <= '0;
      col_last <= '0;
      tile_top <= '0;
      tile_left <= '0;
      frame_row <= '0;
      frame_col <= '0;
      row <= '0;
      read_word <= '0;
      request_valid <= 1'b0;
      request_addr <= '0;
      command_valid <= 1'b0;
      command <= '0;
      stats_beat <= '0;
      desc_ready <= 1'b0;
    end else begin
      if (request_accept || request_drop) begin
        request_valid <= 1'b0;
      end
      if (wr_cmd.ready) begin
        command_valid <= 1'b0;
      end

      unique case (state)
        STATE_IDLE: begin
          desc_ready <= !abort;
          if (tile_taken) begin
            desc_ready <= 1'b0;
            tile_x <= drain_desc.data.tx;
            tile_y <= drain_desc.data.ty;
            last_tile <= drain_desc.data.last_tile;
            read_err <= drain_desc.data.read_err;
            tile_flags[FLAG_READ_ERR-4] <= drain_desc.data.read_err;
            tile_flags[FLAG_UNSETTLED-4] <= drain_desc.data.diverged || drain_desc.data.pass_limit;
            tile_flags[FLAG_PRIOR_REJ-4] <= drain_desc.data.prior_rej;
            tile_flags[FLAG_OCCLUDED-4] <= 1'b0;
            row_first <= max_row(drain_desc.data.row_first[0], CORE_FIRST);
            row_last <= min_row(drain_desc.data.row_last[0], CORE_ROW_LAST);
            col_first <= max_row(drain_desc.data.col_first[0], CORE_FIRST);
            col_last <= min_row(drain_desc.data.col_last[0], CORE_COL_LAST);
            state <= STATE_POSITION;
          end
        end

        // Find the frame position of the first core pixel
        STATE_POSITION: begin
          tile_top <= (DIM_W'(tile_y) << 7) + (DIM_W'(tile_y) << 5);
          tile_left <= (DIM_W'(tile_x) << 8) - (DIM_W'(tile_x) << 5);
          row_bytes <= 16'({col_last - col_first + COL_W'(1), 3'b000});
          state <= STATE_ORIGIN;
        end

        STATE_ORIGIN: begin
          frame_row <= tile_top + DIM_W'(row_first) - FRAME_HALO;
          frame_col <= tile_left + DIM_W'(col_first) - FRAME_HALO;
          state <= STATE_PLACE;
        end

        // Start the address of the first core row
        STATE_PLACE: begin
          state <= STATE_TOP;
        end

        // Return the rows above the core
        STATE_TOP: begin
          if (row == row_first) begin
            state <= STATE_ROW;
          end else if (return_valid) begin
            row <= row + ROW_W'(1);
          end
        end

        STATE_ROW: begin
          if (owner[row] == ROW_OWN_DRAIN && command_free && address_ready) begin
            command_valid <= 1'b1;
            command.tx <= tile_x;
            command.ty <= tile_y;
            command.addr <= address;
            command.bytes <= row_bytes;
            command.job_last <= last_tile && row == row_last && !stats_en;
            read_word <= word_first;
            state <= STATE_READ;
          end
        end

        STATE_READ: begin
          if (request_load) begin
            request_valid <= 1'b1;
            request_addr <= {row, read_word};
            read_word <= read_word + WORD_W'(1);
            if (read_word == word_last) begin
              if (row == row_last) begin
                state <= STATE_SETTLE;
              end else begin
                row   <= row + ROW_W'(1);
                state <= STATE_ROW;
              end
            end
          end
        end

        // Wait for the last answers, then return the rows below the core
        STATE_SETTLE: begin
          if (!request_valid && outstanding == '0) begin
            row   <= row_last + ROW_W'(1);
            state <= STATE_BOTTOM;
          end
        end

        STATE_BOTTOM: begin
          if (row == ROW_COUNT) begin
            state <= STATE_TAIL;
          end else if (return_valid) begin
            row <= row + ROW_W'(1);
          end
        end

        // Finish the tile, then write the statistics after the job's last tile
        STATE_TAIL: begin
          if (!beats_active && !word_valid) begin
            if (sample_prior) begin
              state <= STATE_CHECK_END;
            end else if (last_tile && stats_en) begin
              state <= STATE_STATS_COMMAND;
            end else begin
              state <= STATE_IDLE;
            end
          end
        end

        // End the tile at the ring once the check is done and every check beat has arrived
        STATE_CHECK_END: begin
          if (check_idle && check_beats_done) begin
            state <= STATE_CHECK_EVENT;
          end
        end

        STATE_CHECK_EVENT: begin
          if (!event_valid) begin
            if (last_tile && stats_en) begin
              state <= STATE_STATS_COMMAND;
            end else begin
              state <= STATE_IDLE;
            end
          end
        end

        STATE_STATS_COMMAND: begin
          if (!beat_valid && !stats_busy && command_free) begin
            command_valid <= 1'b1;
            command.tx <= STATS_TILE;
            command.ty <= STATS_TILE;
            command.addr <= stats_base;
            command.bytes <= STATS_BYTES;
            command.job_last <= 1'b1;
            stats_beat <= '0;
            state <= STATE_STATS_BEATS;
          end
        end

        STATE_STATS_BEATS: begin
          if (stats_load) begin
            stats_beat <= stats_beat + STATS_BEAT_W'(1);
            if (stats_beat == STATS_BEAT_W'(STATS_BEATS - 1)) begin
              state <= STATE_IDLE;
            end
          end
        end

        STATE_ABORT: begin
          if (!request_valid && outstanding == '0 && !word_valid && check_idle) begin
            state <= STATE_IDLE;
          end
        end

        default: state <= STATE_IDLE;
      endcase

      if (state == STATE_IDLE) begin
        row <= '0;
      end

      // Drop the tile on abort
      if (abort) begin
        desc_ready <= 1'b0;
        command_valid <= 1'b0;
        if (state != STATE_IDLE && state != STATE_ABORT) begin
          state <= STATE_ABORT;
        end
      end
    end
  end

  // Size a row
  assign pair_first = col_first[COL_W-1:1];
  assign pair_last  = col_last[COL_W-1:1];
  assign word_first = col_first[COL_W-1:COL_W-WORD_W];
  assign word_last  = col_last[COL_W-1:COL_W-WORD_W];
  assign half_last  = !col_last[0];

  // Follow the answers and return each core row after its last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      outstanding <= '0;
      answer_row <= '0;
      answer_word <= '0;
      done_valid <= 1'b0;
      done_row <= '0;
    end else begin
      reserved <= reserved + SLOT_W'(request_load) - SLOT_W'(word_pop) - SLOT_W'(request_drop);
      outstanding <= outstanding + SLOT_W'(request_accept) - SLOT_W'(rec_drain.rsp_valid);
      if (state == STATE_TOP) begin
        answer_row  <= row_first;
        answer_word <= word_first;
      end else if (rec_drain.rsp_valid) begin
        if (answer_row_done) begin
          answer_row  <= answer_row + ROW_W'(1);
          answer_word <= word_first;
        end else begin
          answer_word <= answer_word + WORD_W'(1);
        end
      end
      done_valid <= (return_valid || answer_row_done) && !abort;
      done_row   <= answer_row_done ? answer_row : row;
    end
  end

  // Buffer the answered words
  dof_fifo #(
      .WIDTH(REC_WORD_W),
      .DEPTH(WORD_SLOTS)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_drain.rsp_valid),
      .in_ready (word_in_ready),
      .in_data  (rec_drain.rsp_rdata),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_data),
      .count    (word_count)
  );

  // Cut each word into beats of two records
  // A job with the check sends every pair through the check pipeline, and the first pair of a row
  // waits until the ring holds the rows that the row's taps can reach. A check job that resolved
  // no prior has no ring rows to wait for, so its pairs go straight out, every one unchecked.
  assign sample_prior = fb_en && prior_en;
  assign unchecked_all = fb_en && !prior_en;
  assign beat_row_end = beat_pair == pair_last;
  assign row_start = beat_pair == pair_first;
  assign beat_load = !sample_prior && beats_active && word_valid && beat_free && !abort;
  assign check_issue = sample_prior && beats_active && word_valid && check_ready &&
      (!row_start || need_ready) && !abort;
  assign pair_load = beat_load || check_issue;
  assign word_pop = (pair_load && (beat_pair[LANE_W-1:0] == LANE_W'(WORD_PAIRS - 1) || beat_row_end))
      || ((abort || state == STATE_ABORT) && word_valid);
  assign check_load = check_valid && beat_free && !abort;
  assign check_pop = check_load || (check_valid && (abort || state == STATE_ABORT));
  assign pair_written = {!(beat_row_end && half_last), 1'b1};
  assign word_pair = word_data[beat_pair[LANE_W-1:0]*LANES*REC_W+:LANES*REC_W];
  assign stats_load = state == STATE_STATS_BEATS && beat_free;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      out_pair[lane].u = round_flow(word_pair[lane].u);
      out_pair[lane].v = round_flow(word_pair[lane].v);
      out_pair[lane].xi = word_pair[lane].xi;
      out_pair[lane].conf = read_err ? '0 : word_pair[lane].conf;
      out_pair[lane].flags = {tile_flags, word_pair[lane].flags[3:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_active <= 1'b0;
      beat_pair <= '0;
      beat_row <= '0;
      beat_valid <= 1'b0;
      beat <= '0;
      beat_pixels <= 1'b0;
      beat_unchecked <= '0;
      check_row <= '0;
      check_col <= '0;
    end else begin
      if (wr_beat.ready) begin
        beat_valid <= 1'b0;
      end
      if (state == STATE_POSITION) begin
        beats_active <= 1'b1;
        beat_row <= row_first;
        beat_pair <= pair_first;
      end else if (pair_load) begin
        if (beat_row_end) begin
          beat_pair <= pair_first;
          beat_row  <= beat_row + ROW_W'(1);
          if (beat_row == row_last) begin
            beats_active <= 1'b0;
          end
        end else begin
          beat_pair <= beat_pair + PAIR_W'(1);
        end
      end

      // Follow the frame position of the next pair
      if (state == STATE_PLACE) begin
        check_row <= frame_row;
        check_col <= frame_col;
      end else if (pair_load) begin
        if (beat_row_end) begin
          check_row <= check_row + DIM_W'(1);
          check_col <= frame_col;
        end else begin
          check_col <= check_col + DIM_W'(LANES);
        end
      end

      if (beat_load) begin
        beat_valid <= 1'b1;
        beat_pixels <= 1'b1;
        beat_unchecked <= unchecked_all ? pair_written : '0;
        beat.data <= out_pair;
        beat.strb <= (beat_row_end && half_last) ? 16'h00FF : 16'hFFFF;
        beat.last <= beat_row_end;
      end else if (check_load) begin
        beat_valid <= 1'b1;
        beat_pixels <= 1'b1;
        beat_unchecked <= checked_uncounted;
        beat.data <= checked_pair;
        beat.strb <= checked_side[0] ? 16'h00FF : 16'hFFFF;
        beat.last <= checked_side[1];
      end else if (stats_load) begin
        beat_valid  <= 1'b1;
        beat_pixels <= 1'b0;
        beat.data   <= stats_words[stats_beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
        beat.strb   <= '1;
        beat.last   <= stats_beat == STATS_BEAT_W'(STATS_BEATS - 1);
      end
      if (abort) begin
        beats_active <= 1'b0;
        beat_valid   <= 1'b0;
      end
    end
  end

  // Check each pair against the prior
  dof_out_fbcheck #(
      .SIDE_W(SIDE_W)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .width        (width),
      .height       (height),
      .alpha        (fb_alpha),
      .beta         (fb_beta),
      .conf_cap     (fb_conf_cap),
      .prior_rej    (tile_flags[FLAG_PRIOR_REJ-4]),
      .in_valid     (check_issue),
      .in_ready     (check_ready),
      .in_pixels    (out_pair),
      .in_written   (pair_written),
      .in_col       (check_col),
      .in_row       (check_row),
      .in_row_end   (beat_row_end),
      .in_side      ({beat_row_end, beat_row_end && half_last}),
      .tap_read     (tap_read),
      .tap_x        (tap_x),
      .tap_y        (tap_y),
      .tap_data     (tap_data),
      .row_done     (check_row_done),
      .done_row     (check_done_row),
      .out_valid    (check_valid),
      .out_ready    (check_pop),
      .out_pixels   (checked_pair),
      .out_uncounted(checked_uncounted),
      .out_side     (checked_side),
      .idle         (check_idle)
  );

  // Open and close the tile at the ring, and report a failed check read
  assign check_begin = tile_taken && sample_prior;
  assign check_tx = drain_desc.data.tx;
  assign check_ty = drain_desc.data.ty;
  assign check_end = state == STATE_CHECK_END && check_idle && check_beats_done;
  assign need_row = check_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      event_data  <= '0;
    end else begin
      if (check_event.ready || abort) begin
        event_valid <= 1'b0;
      end
      if (check_end && !abort) begin
        event_valid <= check_read_err;
        event_data.code <= ERR_CHECK_READ;
        event_data.tx <= tile_x;
        event_data.ty <= tile_y;
      end
    end
  end

  assign check_event.valid = event_valid;
  assign check_event.data = event_data;

  // Report tiles and pixels to the statistics
  assign tile_taken = state == STATE_IDLE && drain_desc.valid && desc_ready;
  assign tile_read_err = drain_desc.data.read_err;
  assign tile_diverged = drain_desc.data.diverged;
  assign tile_prior_rej = drain_desc.data.prior_rej;
  assign tile_pass_limit = drain_desc.data.pass_limit;
  assign pixels_sent = wr_beat.valid && wr_beat.ready && beat_pixels;
  assign pixels = beat.data;
  assign pixels_written = {beat.strb[AXI_STRB_W-1], beat.strb[0]};
  assign pixels_unchecked = beat_unchecked;

  assign drain_desc.ready = desc_ready;

  assign rec_drain.req_valid = request_valid;
  assign rec_drain.req_we = 1'b0;
  assign rec_drain.req_addr = request_addr;
  assign rec_drain.req_wdata = '0;

  assign wr_cmd.valid = command_valid;
  assign wr_cmd.data = command;
  assign wr_beat.valid = beat_valid;
  assign wr_beat.data = beat;

  assign idle = state == STATE_IDLE && !request_valid && outstanding == '0 && !word_valid &&
      !command_valid && !beat_valid && !done_valid && check_idle && !event_valid;

  function automatic logic [COL_W-1:0] max_row(input logic [COL_W-1:0] value,
                                               input logic [COL_W-1:0] bound);
    return (value > bound) ? value : bound;
  endfunction

  function automatic logic [COL_W-1:0] min_row(input logic [COL_W-1:0] value,
                                               input logic [COL_W-1:0] bound);
    return (value < bound) ? value : bound;
  endfunction

  function automatic logic signed [FLOW_W-1:0] round_flow(input logic signed [FLOW_W-1:0] value);
    logic signed [FLOW_W:0] sum;
    sum = {value[FLOW_W-1], value} + (FLOW_W + 1)'(1 << (FLOW_FRAC - OUT_FRAC - 1));
    return FLOW_W'(sum >>> (FLOW_FRAC - OUT_FRAC));
  endfunction

`ifndef SYNTHESIS
  // Check the word buffer
  assert property (@(posedge clk) disable iff (!rst_n) reserved >= SLOT_W'(word_count))
  else $error("dof_out_drain: %0d words held for %0d reserved", word_count, reserved);

  assert property (@(posedge clk) disable iff (!rst_n) rec_drain.rsp_valid |-> word_in_ready)
  else $error("dof_out_drain: read answer with no free slot");

  assert property (@(posedge clk) disable iff (!rst_n) rec_drain.rsp_valid |-> outstanding != '0)
  else $error("dof_out_drain: read answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) !(return_valid && answer_row_done))
  else $error("dof_out_drain: two rows returned in one cycle");
`endif

endmodule
