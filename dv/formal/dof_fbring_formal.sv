// Check ring row proof harness

module dof_fbring_formal
  import dof_pkg::*;
#(
    parameter int unsigned FRAME_ROWS = FRAME_MAX
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            abort,
    input logic                            start,
    input logic                            beat_valid,
    input rd_beat_t                        beat_data,
    input logic                            tile_begin,
    input logic                            tile_end,
    input logic     [DIM_W-1:0]            need_row,
    input logic                            row_take,
    input logic                            row_done,
    input logic     [DIM_W-1:0]            done_row,
    input logic     [LANES-1:0]            tap_read,
    input logic     [LANES-1:0][DIM_W-1:0] tap_x,
    input logic     [LANES-1:0][DIM_W-1:0] tap_y,
    input logic                            pick,

    // Free fetcher choices
    input logic                      free_allocate,
    input logic [         DIM_W-1:0] free_first_row,
    input logic [$clog2(TILE_H)-1:0] free_last_index,
    input logic                      free_issue
);

  localparam int unsigned RING_ROWS = 38;
  localparam int unsigned HALF_W = $clog2(RING_ROWS / 2);
  localparam int unsigned SLOT_W = HALF_W + 1;
  localparam int unsigned WORD_W = $clog2(TILE_W / 4);
  localparam int unsigned INDEX_W = $clog2(TILE_H);
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned WIDE_W = $clog2(FRAME_ROWS) + 3;
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(RING_ROWS - 1);
  localparam logic [DIM_W:0] REACH = (DIM_W + 1)'(HALO);
  localparam logic [DIM_W:0] ROW_LIMIT = (DIM_W + 1)'(FRAME_ROWS);
  localparam logic [WIDE_W-1:0] SLOTS = WIDE_W'(RING_ROWS);

  function automatic logic [SLOT_W-1:0] slot_add(input logic [SLOT_W-1:0] slot,
                                                 input logic [WIDE_W-1:0] count);
    logic [WIDE_W-1:0] sum;
    sum = WIDE_W'(slot) + count;
    return SLOT_W'((sum >= SLOTS) ? sum - SLOTS : sum);
  endfunction

  function automatic logic [WIDE_W-1:0] wide(input logic [DIM_W-1:0] value);
    return WIDE_W'(value);
  endfunction

  // Start in reset
  // Every assumption and check below is immediate, so that it holds in the step it names and a
  // depth of one is a one-step induction.
  logic reset_seen;
  logic checking;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb assume (reset_seen || !rst_n);
  assign checking = reset_seen && rst_n;

  // Unit under test
  dof_stream_if #(
      .T(rd_cmd_t)
  ) check_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_beat_t)
  ) check_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                             need_ready;
  fb_tap_t [LANES-1:0][FB_TAPS-1:0] tap_data;
  logic                             tile_beats_done;
  logic                             tile_read_err;
  logic                             idle;

  assign check_cmd.ready  = 1'b1;
  assign check_beat.valid = beat_valid;
  assign check_beat.data  = beat_data;

  dof_out_fbring #(
      .RING_ROWS(RING_ROWS)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .start          (start),
      .fb_en          (1'b1),
      .width          ('0),
      .height         ('0),
      .prior_base     ('0),
      .flow_stride    ('0),
      .check_cmd      (check_cmd.src),
      .check_beat     (check_beat.dst),
      .tile_begin     (tile_begin),
      .tile_tx        ('0),
      .tile_ty        ('0),
      .tile_end       (tile_end),
      .need_row       (need_row),
      .need_ready     (need_ready),
      .row_done       (row_done),
      .done_row       (done_row),
      .tap_read       (tap_read),
      .tap_x          (tap_x),
      .tap_y          (tap_y),
      .tap_data       (tap_data),
      .tile_beats_done(tile_beats_done),
      .tile_read_err  (tile_read_err),
      .idle           (idle)
  );

  // Keep every row inside the frame
  always_comb
    assume (32'(free_last_index) < TILE_H &&
            {1'b0, free_first_row} + (DIM_W + 1)'(free_last_index) < ROW_LIMIT);
  always_comb assume ({1'b0, need_row} < ROW_LIMIT);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tap_rows
    always_comb assume ({1'b0, tap_y[lane]} < ROW_LIMIT);
  end

  // Start a job only on an idle ring, and hold abort until the ring is idle
  logic             job_active;
  logic             aborting;
  logic             drain_taken;
  logic             granted;
  logic [DIM_W-1:0] granted_row;
  logic             done_any;
  logic [DIM_W-1:0] done_last;
  logic             in_flight;

  always_comb assume (!start || (idle && !abort && !aborting && !drain_taken));
  always_comb assume (!aborting || abort || idle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      aborting   <= 1'b0;
    end else begin
      if (start) begin
        job_active <= 1'b1;
      end
      if (abort) begin
        job_active <= 1'b0;
      end
      aborting <= abort;
    end
  end

  // Deliver beats only for issued rows
  // The length of a row is free, because the ring counts rows by row_last alone.
  logic [COUNT_W-1:0] rows_open;
  logic               row_arrives;

  assign row_arrives = beat_valid && beat_data.row_last && !abort;
  always_comb assume (!beat_valid || abort || rows_open != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      rows_open <= '0;
    end else begin
      rows_open <= rows_open + COUNT_W'(u_ring.issue) - COUNT_W'(row_arrives);
    end
  end

  // Drain the tiles in order with free rows, gaps and tap reads
  // Output rows rise and may overlap, so the drain can take a row before it ends the rows before
  // it. A row ends after its last tap read, with the rows that it reaches counted from done_row.
  assign in_flight = granted && (!done_any || done_last < granted_row);

  always_comb assume (!tile_begin || (job_active && !drain_taken && !abort));
  always_comb
    assume (!tile_end || (drain_taken && !in_flight && !tile_begin && tile_beats_done && !abort));
  always_comb
    assume (!row_take || (drain_taken && !tile_end && need_ready && !abort &&
                          (!granted || need_row > granted_row)));
  always_comb
    assume (!row_done || (in_flight && !abort && done_row <= granted_row &&
                          (!done_any || done_row > done_last)));
  always_comb assume (tap_read == '0 || (in_flight && !abort));

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      drain_taken <= 1'b0;
      granted <= 1'b0;
      granted_row <= '0;
      done_any <= 1'b0;
      done_last <= '0;
    end else begin
      if (tile_begin) begin
        drain_taken <= 1'b1;
      end
      if (row_take) begin
        granted <= 1'b1;
        granted_row <= need_row;
      end
      if (row_done) begin
        done_any  <= 1'b1;
        done_last <= done_row;
      end
      if (tile_end) begin
        drain_taken <= 1'b0;
        granted <= 1'b0;
        done_any <= 1'b0;
      end
    end
  end

  // Count the tiles placed and not yet drained, and the rows issued and not yet written
  logic [        1:0]            tiles_held;
  logic [COUNT_W-1:0]            rows_unwritten;
  logic                          row_written;
  logic [ SLOT_W-1:0]            write_slot;
  logic [        1:0][DIM_W-1:0] context_first;

  assign row_written = u_ring.write_valid && u_ring.write_row_end;
  assign write_slot  = {u_ring.write_addr[WORD_W+:HALF_W], u_ring.write_parity};

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      tiles_held <= '0;
      rows_unwritten <= '0;
    end else begin
      tiles_held <= tiles_held + 2'(u_ring.allocate) - 2'(tile_end);
      rows_unwritten <= rows_unwritten + COUNT_W'(u_ring.issue) - COUNT_W'(row_written);
    end
  end

  always_ff @(posedge clk) begin
    if (u_ring.allocate) begin
      context_first[u_ring.fetch_context] <= u_ring.first_row;
    end
  end

  // Follow one window row of one tile
  // The row index never changes after the first step and the tile is the one placed while pick
  // is high, so the solver may follow any row of any tile. The row is needed from its fill until
  // the drain ends its tile or finishes an output row 16 or more rows below it.
  typedef enum logic [2:0] {
    TRACK_NONE,
    TRACK_WAITING,
    TRACK_ISSUED,
    TRACK_FILLED,
    TRACK_DONE
  } track_e;

  logic   [  DIM_W-1:0] tracked_row;
  track_e               track;
  logic   [  DIM_W-1:0] tracked_first;
  logic                 tracked_context;
  logic   [ SLOT_W-1:0] tracked_slot;
  logic   [INDEX_W-1:0] issues_before;
  logic   [COUNT_W-1:0] rows_ahead;
  logic   [COUNT_W-1:0] rows_after;
  logic   [        1:0] tiles_ahead;
  logic                 track_pick;
  logic                 tracking;
  logic                 on_tracked_tile;
  logic                 tracked_released;

  always_ff @(posedge clk) begin
    tracked_row <= tracked_row;
  end

  assign track_pick = track == TRACK_NONE && pick && u_ring.allocate &&
      tracked_row >= u_ring.first_row &&
      {1'b0, tracked_row} <= {1'b0, u_ring.first_row} + (DIM_W + 1)'(u_ring.last_index);
  assign tracking = track == TRACK_WAITING || track == TRACK_ISSUED || track == TRACK_FILLED;
  assign on_tracked_tile = tracking && tiles_ahead == '0 && drain_taken;
  assign tracked_released = on_tracked_tile && row_done &&
      {1'b0, done_row} >= {1'b0, tracked_row} + REACH;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      track <= TRACK_NONE;
      tracked_first <= '0;
      tracked_context <= 1'b0;
      tracked_slot <= '0;
      issues_before <= '0;
      rows_ahead <= '0;
      rows_after <= '0;
      tiles_ahead <= '0;
    end else begin
      // Take the tile
      if (track_pick) begin
        track <= TRACK_WAITING;
        tracked_first <= u_ring.first_row;
        tracked_context <= u_ring.fetch_context;
        issues_before <= INDEX_W'(tracked_row - u_ring.first_row);
        tiles_ahead <= tiles_held - 2'(tile_end);
      end

      // Find the row's issue and fill
      if (track == TRACK_WAITING && u_ring.issue) begin
        if (issues_before == '0) begin
          track <= TRACK_ISSUED;
          tracked_slot <= u_ring.fetch_slot;
          rows_ahead <= rows_unwritten - COUNT_W'(row_written);
          rows_after <= '0;
        end else begin
          issues_before <= issues_before - INDEX_W'(1);
        end
      end
      if ((track == TRACK_ISSUED || track == TRACK_FILLED) && u_ring.issue) begin
        rows_after <= rows_after + COUNT_W'(1);
      end
      if (track == TRACK_ISSUED && row_written) begin
        if (rows_ahead == '0) begin
          track <= TRACK_FILLED;
        end else begin
          rows_ahead <= rows_ahead - COUNT_W'(1);
        end
      end

      // Let the row go with its tile or its last output row
      if (tracking && tile_end) begin
        if (tiles_ahead == '0) begin
          track <= TRACK_DONE;
        end else begin
          tiles_ahead <= tiles_ahead - 2'd1;
        end
      end
      if (tracked_released) begin
        track <= TRACK_DONE;
      end
    end
  end

  // Find the grants and tap reads that reach the tracked row
  // A tap read at row y takes rows y and y + 1, and an output row reaches 16 rows up and 17 rows
  // down from its own. A tap is followed when a row that is taken and not yet ended can reach it,
  // and a tap above the tile's first row carries no weight.
  logic [LANES-1:0] tap_upper;
  logic [LANES-1:0] tap_lower;
  logic [LANES-1:0] upper_q;
  logic [LANES-1:0] lower_q;
  logic             need_reaches;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      logic in_reach;
      in_reach = tap_read[lane] && on_tracked_tile && in_flight &&
          (!done_any || {1'b0, tap_y[lane]} + REACH > {1'b0, done_last}) &&
          {1'b0, tap_y[lane]} <= {1'b0, granted_row} + REACH;
      tap_upper[lane] = in_reach && tap_y[lane] == tracked_row;
      tap_lower[lane] = in_reach && {1'b0, tap_y[lane]} + (DIM_W + 1)'(1) == {1'b0, tracked_row} &&
          tap_y[lane] >= tracked_first;
    end
  end

  assign need_reaches = on_tracked_tile && need_ready &&
      {1'b0, need_row} + REACH + (DIM_W + 1)'(1) >= {1'b0, tracked_row} &&
      {1'b0, need_row} <= {1'b0, tracked_row} + REACH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_q <= '0;
      lower_q <= '0;
    end else begin
      upper_q <= tap_upper;
      lower_q <= tap_lower;
    end
  end

  // Check that no row is granted, read or counted before it is filled
  always_comb begin
    ap_need_filled : assert (!checking || !need_reaches || track == TRACK_FILLED);
  end

  always_comb begin
    ap_tap_filled : assert (!checking || (tap_upper | tap_lower) == '0 || track == TRACK_FILLED);
  end

  always_comb begin
    ap_tile_filled :
    assert (!checking || !on_tracked_tile || !tile_beats_done || track == TRACK_FILLED);
  end

  // Check that the row is written to its slot and that its taps read that slot
  // The bank of the slot's row parity must be read at the slot's word, whichever pair it holds.
  always_comb begin
    ap_write_slot :
    assert (!checking || !(track == TRACK_ISSUED && rows_ahead == '0 && u_ring.write_valid) ||
            write_slot == tracked_slot);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [HALF_W-1:0] read_half [2];
    logic [SLOT_W-1:0] read_slot;

    for (genvar pair_parity = 0; pair_parity < 2; pair_parity++) begin : g_pair
      assign read_half[pair_parity] =
          u_ring.bank_raddr[lane][tracked_slot[0]][pair_parity][WORD_W+:HALF_W];
    end

    always_comb begin
      ap_read_slot :
      assert (!checking || !(upper_q[lane] || lower_q[lane]) ||
              (u_ring.offset_valid[lane] && read_half[0] == tracked_slot[SLOT_W-1:1] &&
               read_half[1] == tracked_slot[SLOT_W-1:1]));
    end

    // Tie the registered tap to the tracked slot
    assign read_slot = slot_add(
        u_ring.offset_ref_slot[lane], WIDE_W'(u_ring.offset_row[lane]) + WIDE_W'(lower_q[lane])
    );

    always_comb begin
      track_read_offset :
      assert (!checking || !(upper_q[lane] || lower_q[lane]) ||
              (!(upper_q[lane] && lower_q[lane]) && u_ring.offset_row[lane] <= SLOT_LAST &&
               u_ring.offset_ref_slot[lane] <= SLOT_LAST && read_slot == tracked_slot));
    end
  end

  // Check that no other row is written to the slot while the row is needed
  always_comb begin
    ap_slot_kept :
    assert (!checking || track != TRACK_FILLED || !u_ring.write_valid ||
            write_slot != tracked_slot);
  end

  // Measure the ring's state in rows of each tile
  // The lemmas below make the checks inductive. The ring_ lemmas hold without the tracked row and
  // are proved on their own, and the track_ lemmas tie the tracked row to them.
  logic                                 drain;
  logic                                 newer;
  logic                                 fetching;
  logic                                 row_end_write;
  logic                                 tile_end_write;
  logic        [       1:0]             tiles_complete;
  logic        [       1:0]             tiles_arrived;
  logic        [       1:0][WIDE_W-1:0] issued;
  logic        [       1:0][WIDE_W-1:0] arrived;
  logic        [       1:0][WIDE_W-1:0] written;
  logic        [       1:0][WIDE_W-1:0] released;
  logic        [       1:0][WIDE_W-1:0] rows;
  logic        [       1:0][WIDE_W-1:0] arrived_model;
  logic        [       1:0]             context_fetching;
  logic        [       1:0]             context_small;
  logic        [WIDE_W-1:0]             open_model;
  logic        [WIDE_W-1:0]             tracked_index;
  logic        [WIDE_W-1:0]             tracked_offset;
  logic        [WIDE_W-1:0]             tracked_position;
  logic        [WIDE_W-1:0]             held_total;
  logic        [SLOT_W-1:0]             fill_previous;
  logic signed [ DIM_W+1:0]             released_bound;
  logic signed [ DIM_W+1:0]             last_done_row;
  logic        [WIDE_W-1:0]             granted_reach;
  logic        [WIDE_W-1:0]             drain_next;
  logic signed [ DIM_W+1:0]             drain_ref_row;

  assign drain = u_ring.drain_context;
  assign newer = !drain;
  assign fetching = !u_ring.fetch_idle;
  assign row_end_write = u_ring.write_valid && u_ring.write_row_end;
  assign tile_end_write = u_ring.write_valid && u_ring.write_tile_end;
  assign tiles_complete = 2'(u_ring.context_valid[0] && u_ring.context_complete[0]) +
      2'(u_ring.context_valid[1] && u_ring.context_complete[1]);
  assign tiles_arrived = tiles_complete + 2'(tile_end_write);
  assign fill_previous = (u_ring.fill_slot == '0) ? SLOT_LAST : u_ring.fill_slot - SLOT_W'(1);
  assign tracked_index = wide(tracked_row) - wide(tracked_first);
  assign tracked_offset = wide(tracked_row) - wide(u_ring.context_ref_row[tracked_context]);
  assign tracked_position = (tiles_ahead == '0) ? tracked_offset :
      WIDE_W'(u_ring.context_held[drain]) + tracked_index;
  assign held_total = WIDE_W'(u_ring.context_held[0]) + WIDE_W'(u_ring.context_held[1]);
  assign released_bound = {u_ring.release_bound[DIM_W], u_ring.release_bound};
  assign last_done_row = released_bound + (DIM_W + 2)'(HALO);
  assign granted_reach = wide(granted_row) + WIDE_W'(HALO + 1);
  assign drain_next = wide(u_ring.context_next_row[drain]);
  assign drain_ref_row = $signed({2'b0, u_ring.context_ref_row[drain]});

  always_comb begin
    open_model = '0;
    for (int index = 0; index < 2; index++) begin
      logic full;
      released[index] = wide(u_ring.context_ref_row[index]) - wide(context_first[index]);
      written[index] = wide(u_ring.context_next_row[index]) - wide(context_first[index]);
      issued[index] = WIDE_W'(u_ring.context_held[index]) + released[index];
      arrived[index] = written[index] + WIDE_W'(row_end_write && u_ring.write_context == index[0]);
      rows[index] = WIDE_W'(u_ring.context_last_index[index]) + WIDE_W'(1);
      context_fetching[index] = fetching && u_ring.fetch_context == index[0];
      context_small[index] = !u_ring.context_valid[index] ||
          ({1'b0, context_first[index]} < ROW_LIMIT &&
           {1'b0, u_ring.context_next_row[index]} <= ROW_LIMIT);

      // Find the rows that have arrived from the fill's place
      full = (index[0] == drain) ? tiles_arrived >= 2'd1 : tiles_arrived == 2'd2;
      if (full) begin
        arrived_model[index] = rows[index];
      end else if (u_ring.fill_context == index[0]) begin
        arrived_model[index] = WIDE_W'(u_ring.fill_index);
      end else begin
        arrived_model[index] = '0;
      end
      if (u_ring.context_valid[index]) begin
        open_model = open_model + issued[index] - arrived[index];
      end
    end
  end

  // Find each slot from the one after it
  // Rows take slots in issue order, so every held, open or unwritten row lies a known count of
  // slots before the fetch slot.
  logic [SLOT_W-1:0] drain_end_slot;
  logic [SLOT_W-1:0] newer_ref_slot;
  logic [SLOT_W-1:0] fetch_end_slot;
  logic [SLOT_W-1:0] fill_end_slot;
  logic [SLOT_W-1:0] write_end_slot;
  logic [SLOT_W-1:0] tracked_ref_slot;
  logic [SLOT_W-1:0] tracked_end_slot;

  assign drain_end_slot = slot_add(u_ring.context_ref_slot[drain], WIDE_W'(u_ring.slots_used));
  assign newer_ref_slot = slot_add(
      u_ring.context_ref_slot[drain], WIDE_W'(u_ring.context_held[drain])
  );
  assign fetch_end_slot = slot_add(
      u_ring.context_ref_slot[u_ring.fetch_context],
      WIDE_W'(u_ring.context_held[u_ring.fetch_context])
  );
  assign fill_end_slot = slot_add(u_ring.fill_slot, WIDE_W'(rows_open));
  assign write_end_slot = slot_add(write_slot, WIDE_W'(rows_unwritten));
  assign tracked_ref_slot = slot_add(u_ring.context_ref_slot[tracked_context], tracked_offset);
  assign tracked_end_slot = slot_add(tracked_slot, WIDE_W'(rows_after) + WIDE_W'(1));

  // Job, tiles and drain
  always_comb begin
    ring_job :
    assert (!checking || (job_active == u_ring.u_fetch.job && drain_taken == u_ring.drain_taken &&
                          tiles_held <= 2'd2 &&
                          tiles_held == 2'(u_ring.context_valid[0]) + 2'(u_ring.context_valid[1]) &&
                          u_ring.context_valid[drain] == (tiles_held != '0)));
  end

  always_comb begin
    ring_idle : assert (!checking || job_active || (!fetching && tiles_held == '0 && !drain_taken));
  end

  always_comb begin
    ring_fetch_context :
    assert (!checking || !job_active ||
            (fetching ? (tiles_held != '0 &&
                         u_ring.fetch_context == (drain ^ (tiles_held == 2'd2))) :
                        u_ring.fetch_context == (drain ^ (tiles_held == 2'd1))));
  end

  always_comb begin
    ring_drain :
    assert (!checking || ((!granted || (drain_taken && u_ring.context_valid[drain])) &&
                          (!done_any || (granted && done_last <= granted_row)) &&
                          u_ring.release_armed == done_any &&
                          (!done_any || last_done_row == $signed(
        {2'b0, done_last}
    ))));
  end

  always_comb begin
    ring_granted :
    assert (!checking || !granted || u_ring.context_complete[drain] || granted_reach < drain_next);
  end

  always_comb begin
    ring_small :
    assert (!checking || ((!granted || {1'b0, granted_row} < ROW_LIMIT) && context_small == '1));
  end

  // Slots
  always_comb begin
    ring_slots :
    assert (!checking || (u_ring.fetch_slot <= SLOT_LAST && u_ring.fill_slot <= SLOT_LAST &&
                          u_ring.context_ref_slot[0] <= SLOT_LAST &&
                          u_ring.context_ref_slot[1] <= SLOT_LAST && held_total <= SLOTS &&
                          (!u_ring.write_valid || write_slot <= SLOT_LAST)));
  end

  always_comb begin
    ring_slot_chain :
    assert (!checking || (tiles_held == '0 ? u_ring.slots_used == '0 :
                          (u_ring.fetch_slot == drain_end_slot &&
                           (tiles_held != 2'd2 ||
                            u_ring.context_ref_slot[newer] == newer_ref_slot))));
  end

  always_comb begin
    ring_fetch_slot : assert (!checking || !fetching || u_ring.fetch_slot == fetch_end_slot);
  end

  always_comb begin
    ring_fill_chain :
    assert (!checking || (WIDE_W'(rows_open) <= SLOTS && u_ring.fetch_slot == fill_end_slot &&
                          WIDE_W'(rows_open) == open_model &&
                          rows_unwritten == rows_open + COUNT_W'(row_end_write)));
  end

  // Fill and write stage
  always_comb begin
    ring_write_stage :
    assert (!checking || !u_ring.write_valid ||
            (u_ring.context_valid[u_ring.write_context] &&
             (u_ring.write_row_end ?
              write_slot == fill_previous &&
              u_ring.write_context == (u_ring.fill_context ^ u_ring.write_tile_end) :
              write_slot == u_ring.fill_slot && rows_open != '0 &&
              u_ring.write_context == u_ring.fill_context && !u_ring.write_tile_end)));
  end

  always_comb begin
    ring_write_place :
    assert (!checking || !u_ring.write_valid ||
            (rows_unwritten != '0 && write_end_slot == u_ring.fetch_slot));
  end

  always_comb begin
    ring_fill_valid :
    assert (!checking || rows_open == '0 || u_ring.context_valid[u_ring.fill_context]);
  end

  always_comb begin
    ring_fill :
    assert (!checking || (tiles_arrived <= tiles_held &&
                          u_ring.fill_context == (drain ^ tiles_arrived[0]) &&
                          (tiles_arrived != tiles_held ?
                           u_ring.context_valid[u_ring.fill_context] &&
                           WIDE_W'(u_ring.fill_index) < rows[u_ring.fill_context] :
                           u_ring.fill_index == '0) &&
                          (!row_end_write || u_ring.write_tile_end ==
                           (arrived[u_ring.write_context] == rows[u_ring.write_context])) &&
                          (!u_ring.context_complete[newer] || !u_ring.context_valid[newer] ||
                           u_ring.context_complete[drain])));
  end

  // Rows of each tile
  for (genvar index = 0; index < 2; index++) begin : g_context
    always_comb begin
      ring_rows :
      assert (!checking || !u_ring.context_valid[index] ||
              (u_ring.context_ref_row[index] >= context_first[index] &&
               u_ring.context_next_row[index] >= u_ring.context_ref_row[index] &&
               WIDE_W'(u_ring.context_held[index]) <= SLOTS && arrived[index] <= issued[index] &&
               issued[index] <= rows[index] &&
               wide(
          context_first[index]
      ) + rows[index] <= WIDE_W'(ROW_LIMIT)));
    end

    always_comb begin
      ring_arrived :
      assert (!checking || !u_ring.context_valid[index] || arrived[index] == arrived_model[index]);
    end

    always_comb begin
      ring_complete :
      assert (!checking || !u_ring.context_valid[index] ||
              u_ring.context_complete[index] == (written[index] == rows[index]));
    end

    always_comb begin
      ring_issued :
      assert (!checking || !u_ring.context_valid[index] ||
              (context_fetching[index] ?
               issued[index] + WIDE_W'(u_ring.u_fetch.rows_left) + WIDE_W'(1) == rows[index] :
               issued[index] == rows[index]));
    end

    always_comb begin
      ring_held :
      assert (!checking || u_ring.context_valid[index] || u_ring.context_held[index] == '0);
    end
  end

  // Released rows
  always_comb begin
    ring_release :
    assert (!checking || ((!u_ring.context_valid[newer] ||
                           u_ring.context_ref_row[newer] == context_first[newer]) &&
                          (!u_ring.context_valid[drain] ||
                           u_ring.context_ref_row[drain] == context_first[drain] ||
                           (u_ring.release_armed &&
                            drain_ref_row <= released_bound + (DIM_W + 2)'(1)))));
  end

  // Tracked row
  always_comb begin
    track_tile :
    assert (!checking || !tracking ||
            ({1'b0, tracked_row} < ROW_LIMIT && tiles_ahead < tiles_held &&
             tracked_context == (drain ^ tiles_ahead[0]) &&
             context_first[tracked_context] == tracked_first &&
             tracked_index < rows[tracked_context]));
  end

  always_comb begin
    track_waiting :
    assert (!checking || track != TRACK_WAITING ||
            (context_fetching[tracked_context] &&
             issued[tracked_context] + WIDE_W'(issues_before) == tracked_index));
  end

  always_comb begin
    track_issued :
    assert (!checking || track != TRACK_ISSUED ||
            (tracked_index < issued[tracked_context] &&
             written[tracked_context] <= tracked_index &&
             WIDE_W'(rows_ahead) == tracked_index - written[tracked_context] +
             ((tiles_ahead != '0) ? issued[drain] - written[drain] : '0) &&
             rows_unwritten == rows_ahead + rows_after + COUNT_W'(1) &&
             tracked_slot == tracked_ref_slot));
  end

  always_comb begin
    track_filled :
    assert (!checking || track != TRACK_FILLED ||
            (tracked_index < written[tracked_context] &&
             u_ring.context_ref_row[tracked_context] <= tracked_row &&
             tracked_slot == tracked_ref_slot));
  end

  always_comb begin
    track_after :
    assert (!checking || !(track == TRACK_ISSUED || track == TRACK_FILLED) ||
            (tracked_slot <= SLOT_LAST && u_ring.fetch_slot == tracked_end_slot &&
             tracked_position + WIDE_W'(rows_after) + WIDE_W'(1) == WIDE_W'(u_ring.slots_used) &&
             (track == TRACK_ISSUED || rows_unwritten <= rows_after)));
  end

  always_comb begin
    track_release :
    assert (!checking || !tracking || tiles_ahead != '0 || !u_ring.release_armed ||
            released_bound < $signed(
        {2'b0, tracked_row}
    ));
  end

  // Reach a grant at the row's edge and a read of both its taps
  always_comb begin
    cp_need_edge :
    cover (checking && need_reaches &&
           {1'b0, need_row} + REACH + (DIM_W + 1)'(1) == {1'b0, tracked_row});
  end

  always_comb begin
    cp_tap_read : cover (checking && tap_upper != '0 && tap_lower != '0);
  end

endmodule
