// Check ring checker

module dof_fbring_chk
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

    // Check streams
    input logic     cmd_valid,
    input logic     cmd_ready,
    input rd_cmd_t  cmd_data,
    input logic     beat_valid,
    input logic     beat_ready,
    input rd_beat_t beat_data,

    // Drain side
    input logic                           tile_begin,
    input logic [TILE_X_W-1:0]            tile_tx,
    input logic [TILE_Y_W-1:0]            tile_ty,
    input logic                           tile_end,
    input logic [   DIM_W-1:0]            need_row,
    input logic                           need_ready,
    input logic                           row_done,
    input logic [   DIM_W-1:0]            done_row,
    input logic [   LANES-1:0]            tap_read,
    input logic [   LANES-1:0][DIM_W-1:0] tap_y,
    input logic                           tile_beats_done,
    input logic                           tile_read_err,
    input logic                           idle
);

  localparam int unsigned MAX_TILES = 512;

  // Issued row waiting for its beats
  typedef struct {
    int ordinal;
    int beats;
  } row_t;

  logic active;
  int tiles_x;
  int tiles_y;
  int command_ordinal;
  int command_row;
  int drain_ordinal;
  logic drain_taken;
  int issued_rows;
  int arrived_rows;
  int written_rows;
  int ended_rows;
  int drain_freed;
  int granted_row;
  logic granted;
  int beats_in_row;
  row_t open_rows[$];
  logic [MAX_TILES-1:0] failed_tiles;

  // Window of the drained tile
  int drain_first;
  int drain_last;
  int drain_rows;
  int drain_arrived;
  int drain_written;
  int expected_x;
  int expected_y;
  logic [LANES-1:0] tap_unfilled;
  logic need_early;
  logic drain_failed;
  logic overfull;

  function automatic int window_first_row(input int ordinal);
    return (ordinal / tiles_x == 0) ? 0 : 160 * (ordinal / tiles_x) - 16;
  endfunction

  function automatic int window_last_row(input int ordinal);
    int bottom = 160 * (ordinal / tiles_x) + 175;
    return (bottom < int'(height) - 1) ? bottom : int'(height) - 1;
  endfunction

  function automatic int window_first_col(input int ordinal);
    return (ordinal % tiles_x == 0) ? 0 : 224 * (ordinal % tiles_x) - 16;
  endfunction

  function automatic int window_last_col(input int ordinal);
    int right = 224 * (ordinal % tiles_x) + 239;
    return (right < int'(width) - 1) ? right : int'(width) - 1;
  endfunction

  function automatic int window_rows(input int ordinal);
    return window_last_row(ordinal) - window_first_row(ordinal) + 1;
  endfunction

  assign drain_first = window_first_row(drain_ordinal);
  assign drain_last = window_last_row(drain_ordinal);
  assign drain_rows = drain_last - drain_first + 1;
  assign drain_arrived = (arrived_rows - ended_rows < drain_rows) ? arrived_rows - ended_rows :
      drain_rows;
  assign drain_written = (written_rows - ended_rows < drain_rows) ? written_rows - ended_rows :
      drain_rows;
  assign expected_x = drain_ordinal % tiles_x;
  assign expected_y = drain_ordinal / tiles_x;
  assign overfull = issued_rows - ended_rows - drain_freed > int'(RING_ROWS);

  always_comb begin
    drain_failed = failed_tiles[drain_ordinal%MAX_TILES];
  end

  // The stride may be any value, and the data is checked by the unit test.
  logic unused_fields;
  assign unused_fields = ^{cmd_data.stride, beat_data.data};

  // Find the first need row whose rows have not all arrived
  assign need_early = drain_taken && need_ready &&
      (int'(need_row) + 17 < drain_last ? int'(need_row) + 17 : drain_last) - drain_first >=
      drain_arrived;

  // Find tap reads of rows not yet written
  // Only taps of rows that the granted output rows can reach are checked, because the caller gives
  // any other tap no weight.
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      int row;
      int lower;
      row = int'(tap_y[lane]);
      lower = (row + 1 < drain_last) ? row + 1 : drain_last;
      tap_unfilled[lane] = tap_read[lane] && drain_taken && granted && row >= drain_first &&
          row <= drain_last && row <= granted_row + 16 && lower - drain_first >= drain_arrived;
    end
  end

  // Follow the job, its commands, beats and drained tiles
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      active <= 1'b0;
      drain_taken <= 1'b0;
      granted <= 1'b0;
      open_rows.delete();
      beats_in_row <= 0;
    end else if (start) begin
      active <= fb_en;
      tiles_x <= (int'(width) + 223) / 224;
      tiles_y <= (int'(height) + 159) / 160;
      command_ordinal <= 0;
      command_row <= 0;
      drain_ordinal <= 0;
      drain_taken <= 1'b0;
      issued_rows <= 0;
      arrived_rows <= 0;
      written_rows <= 0;
      ended_rows <= 0;
      drain_freed <= 0;
      granted <= 1'b0;
      beats_in_row <= 0;
      open_rows.delete();
      failed_tiles <= '0;
    end else if (active) begin
      // A row is written into the ring one cycle after its last beat
      written_rows <= arrived_rows;

      // Check each command against the window of the ring's next row
      if (cmd_valid && cmd_ready) begin
        int first_col;
        int beats;
        logic [AXI_ADDR_W-1:0] base;
        first_col = window_first_col(command_ordinal);
        beats = window_last_col(command_ordinal) / 2 - first_col / 2 + 1;
        base = prior_base + AXI_ADDR_W'(command_row) * AXI_ADDR_W'(flow_stride) +
            AXI_ADDR_W'(8 * first_col);
        if (command_ordinal >= tiles_x * tiles_y) begin
          $error("dof_fbring: check command after the job's last tile");
        end
        if (cmd_data.stream != STREAM_CHECK || cmd_data.rows != 1 ||
            int'(cmd_data.tx) != command_ordinal % tiles_x ||
            int'(cmd_data.ty) != command_ordinal / tiles_x || cmd_data.base != base ||
            int'(cmd_data.row_bytes) != 16 * beats) begin
          $error(
              "dof_fbring: command (%0d, %0d) at %h of %0d bytes, expected row %0d of tile (%0d, %0d) at %h of %0d bytes",
              cmd_data.tx, cmd_data.ty, cmd_data.base, cmd_data.row_bytes, command_row,
              command_ordinal % tiles_x, command_ordinal / tiles_x, base, 16 * beats);
        end
        if (command_ordinal > drain_ordinal + 1) begin
          $error("dof_fbring: row of tile %0d fetched while tile %0d is drained", command_ordinal,
                 drain_ordinal);
        end
        open_rows.push_back('{ordinal: command_ordinal, beats: beats});
        issued_rows <= issued_rows + 1;
        if (command_row == window_last_row(command_ordinal)) begin
          command_ordinal <= command_ordinal + 1;
          command_row <= window_first_row(command_ordinal + 1);
        end else begin
          command_row <= command_row + 1;
        end
      end

      // Pair beats with their rows
      if (beat_valid && beat_ready) begin
        if (open_rows.size() == 0) begin
          $error("dof_fbring: check beat with no row outstanding");
        end else begin
          int last;
          last = int'(beats_in_row + 1 == open_rows[0].beats);
          if (int'(beat_data.tx) != open_rows[0].ordinal % tiles_x ||
              int'(beat_data.ty) != open_rows[0].ordinal / tiles_x) begin
            $error("dof_fbring: beat of tile (%0d, %0d) for a row of tile %0d", beat_data.tx,
                   beat_data.ty, open_rows[0].ordinal);
          end
          if (beat_data.stream != STREAM_CHECK || beat_data.nbytes != 5'd16) begin
            $error("dof_fbring: beat of stream %0d with %0d bytes", beat_data.stream,
                   beat_data.nbytes);
          end
          if (beat_data.row_last != last[0] || beat_data.cmd_last != last[0]) begin
            $error("dof_fbring: beat %0d of %0d marked last %0d", beats_in_row, open_rows[0].beats,
                   beat_data.row_last);
          end
          if (beat_data.err) begin
            failed_tiles[open_rows[0].ordinal%MAX_TILES] <= 1'b1;
          end
          if (last != 0) begin
            void'(open_rows.pop_front());
            beats_in_row <= 0;
            arrived_rows <= arrived_rows + 1;
          end else begin
            beats_in_row <= beats_in_row + 1;
          end
        end
      end

      // Follow the drain
      if (tile_begin) begin
        drain_taken <= 1'b1;
        granted <= 1'b0;
      end
      if (drain_taken && need_ready) begin
        granted <= 1'b1;
        if (!granted || int'(need_row) > granted_row) begin
          granted_row <= int'(need_row);
        end
      end
      if (row_done && drain_taken && int'(done_row) - 15 - drain_first > drain_freed) begin
        drain_freed <= (int'(done_row) - 15 - drain_first < drain_rows) ?
            int'(done_row) - 15 - drain_first : drain_rows;
      end
      if (tile_end) begin
        drain_taken <= 1'b0;
        granted <= 1'b0;
        drain_ordinal <= drain_ordinal + 1;
        ended_rows <= ended_rows + drain_rows;
        drain_freed <= 0;
      end
    end
  end

  // Check the ring's room
  assert property (@(posedge clk) disable iff (!rst_n) !overfull)
  else
    $error(
        "dof_fbring: row fetched with %0d rows held in a ring of %0d",
        issued_rows - ended_rows - drain_freed,
        RING_ROWS
    );

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_ready)
  else $error("dof_fbring: check beat held back");

  // Check the row gating
  assert property (@(posedge clk) disable iff (!rst_n) !need_early)
  else
    $error(
        "dof_fbring: need_ready for row %0d with %0d of %0d window rows arrived",
        need_row,
        drain_arrived,
        drain_rows
    );

  assert property (@(posedge clk) disable iff (!rst_n) tap_unfilled == '0)
  else $error("dof_fbring: tap read of row %0d not yet filled", tap_y[tap_unfilled[1]]);

  // Check the drain's tile order
  assert property (@(posedge clk) disable iff (!rst_n || !active)
                   tile_begin |-> !drain_taken && int'(tile_tx) == expected_x &&
                   int'(tile_ty) == expected_y)
  else
    $error(
        "dof_fbring: drain takes tile (%0d, %0d), the ring's next tile is (%0d, %0d)",
        tile_tx,
        tile_ty,
        expected_x,
        expected_y
    );

  assert property (@(posedge clk) disable iff (!rst_n || !active)
                   tile_end |-> drain_taken && drain_arrived == drain_rows)
  else
    $error("dof_fbring: tile ended with %0d of %0d window rows arrived", drain_arrived, drain_rows);

  assert property (@(posedge clk) disable iff (!rst_n || !active)
                   drain_taken |-> tile_beats_done == (drain_written == drain_rows))
  else
    $error(
        "dof_fbring: tile_beats_done %0d with %0d of %0d rows",
        tile_beats_done,
        drain_written,
        drain_rows
    );

  assert property (@(posedge clk) disable iff (!rst_n || !active)
                   drain_taken && tile_beats_done |->
                   tile_read_err == drain_failed)
  else $error("dof_fbring: tile_read_err %0d for tile %0d", tile_read_err, drain_ordinal);

  // Check that the ring works only for jobs with the check
  assert property (@(posedge clk) disable iff (!rst_n) tap_read != '0 |-> fb_en && active)
  else $error("dof_fbring: tap read without the check");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> fb_en)
  else $error("dof_fbring: check command without the check");

  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !cmd_valid)
  else $error("dof_fbring: check command offered during an abort");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !cmd_valid)
  else $error("dof_fbring: idle with a command offered");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, need_ready, tile_beats_done, idle}
  ))
  else $error("dof_fbring: control output unknown");

endmodule
