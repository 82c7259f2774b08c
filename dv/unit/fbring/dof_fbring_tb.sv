// Check ring testbench

module dof_fbring_tb;
  import dof_pkg::*;

  localparam int unsigned RING_ROWS = 38;
  localparam int REACH = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned tick = 0;

  always #5 clk = ~clk;

  // Unit under test
  logic                                  abort = 1'b0;
  logic                                  start = 1'b0;
  logic                                  fb_en = 1'b0;
  logic    [     DIM_W-1:0]              width = '0;
  logic    [     DIM_W-1:0]              height = '0;
  logic    [AXI_ADDR_W-1:0]              prior_base = '0;
  logic    [  STRIDE_W-1:0]              flow_stride = '0;
  logic                                  tile_begin = 1'b0;
  logic    [  TILE_X_W-1:0]              tile_tx = '0;
  logic    [  TILE_Y_W-1:0]              tile_ty = '0;
  logic                                  tile_end = 1'b0;
  logic    [     DIM_W-1:0]              need_row = '0;
  logic                                  need_ready;
  logic                                  row_done = 1'b0;
  logic    [     DIM_W-1:0]              done_row = '0;
  logic    [     LANES-1:0]              tap_read = '0;
  logic    [     LANES-1:0][  DIM_W-1:0] tap_x = '0;
  logic    [     LANES-1:0][  DIM_W-1:0] tap_y = '0;
  fb_tap_t [     LANES-1:0][FB_TAPS-1:0] tap_data;
  logic                                  tile_beats_done;
  logic                                  tile_read_err;
  logic                                  idle;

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

  dof_out_fbring #(
      .RING_ROWS(RING_ROWS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .start          (start),
      .fb_en          (fb_en),
      .width          (width),
      .height         (height),
      .prior_base     (prior_base),
      .flow_stride    (flow_stride),
      .check_cmd      (check_cmd.src),
      .check_beat     (check_beat.dst),
      .tile_begin     (tile_begin),
      .tile_tx        (tile_tx),
      .tile_ty        (tile_ty),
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

  // Results
  // Every scenario is one check, which passes when none of its comparisons failed.
  int passed = 0;
  int failed = 0;
  int mismatches = 0;
  int scenario_mismatches = 0;

  function automatic void compare(input bit condition, input string what);
    if (!condition) begin
      mismatches++;
      scenario_mismatches++;
      if (mismatches <= 20) begin
        $display("FAIL at tick %0d: %s", tick, what);
      end
    end
  endfunction

  function automatic void begin_scenario(input string name);
    scenario_mismatches = 0;
    $display("test: %s", name);
  endfunction

  function automatic void end_scenario(input string name);
    if (scenario_mismatches == 0) begin
      passed++;
      $display("test: %s passed", name);
    end else begin
      failed++;
      $display("test: %s FAILED, %0d mismatches", name, scenario_mismatches);
    end
  endfunction

  // Prior buffer and failing beats
  logic [REC_W-1:0] memory[logic [AXI_ADDR_W-1:0]];
  bit failing_beats[logic [AXI_ADDR_W-1:0]];

  // Read stream settings
  int cmd_ready_percent = 100;
  int beat_percent = 100;
  int latency_max = 0;

  // Drain settings
  int row_cycles_max = 112;
  int read_percent = 100;
  int drain_gap_max = 0;

  // Read stream state
  typedef struct {
    rd_cmd_t command;
    int unsigned due;
  } pending_t;

  pending_t pending[$];
  int beat_index = 0;
  int commands_seen = 0;
  int beats_sent = 0;
  int ready_low = 0;
  bit stream_drop = 1'b0;

  // Expected taps
  typedef struct {
    int unsigned due;
    int lane;
    fb_tap_t [FB_TAPS-1:0] taps;
    logic [FB_TAPS-1:0] known;
  } expect_t;

  expect_t expected[$];
  int taps_checked = 0;
  int taps_free = 0;

  // Geometry of the job
  int tiles_x;
  int tiles_y;

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] record_addr(input int x, input int y);
    return prior_base + AXI_ADDR_W'(y) * AXI_ADDR_W'(flow_stride) + AXI_ADDR_W'(8 * x);
  endfunction

  function automatic logic [REC_W-1:0] read_record(input logic [AXI_ADDR_W-1:0] addr);
    return memory.exists(addr) ? memory[addr] : {addr[31:0], ~addr[31:0]};
  endfunction

  // Give the prior record of frame position (x, y) as a tap
  // A tap without a prior value carries u and v of zero, and a prior u of -32768 is read as -32767.
  function automatic fb_tap_t prior_tap(input int x, input int y);
    fb_tap_t tap;
    record_t record;
    logic [AXI_ADDR_W-1:0] addr;
    addr   = record_addr(x, y);
    record = read_record(addr);
    if (failing_beats.exists({addr[AXI_ADDR_W-1:4], 4'h0})) begin
      tap = '{err: 1'b1, valid: 1'b0, v: '0, u: '0};
    end else if (record.conf == '0) begin
      tap = '{err: 1'b0, valid: 1'b0, v: '0, u: '0};
    end else begin
      tap = '{
          err: 1'b0,
          valid: 1'b1,
          v: record.v,
          u: (record.u == -16'sd32768) ? -16'sd32767 : record.u
      };
    end
    return tap;
  endfunction

  // Window of tile (tx, ty)
  function automatic void tile_window(input int tx, input int ty, output int first_row,
                                      output int last_row, output int first_col,
                                      output int last_col);
    first_row = max2(0, 160 * ty - REACH);
    last_row  = min2(int'(height) - 1, 160 * ty + 175);
    first_col = max2(0, 224 * tx - REACH);
    last_col  = min2(int'(width) - 1, 224 * tx + 239);
  endfunction

  // Fill the prior buffer of a job
  task automatic make_prior(input int frame_width, input int frame_height, input int extra,
                            input int failures);
    width = DIM_W'(frame_width);
    height = DIM_W'(frame_height);
    flow_stride = STRIDE_W'((8 * frame_width + 15) / 16 * 16 + 16 * extra);
    prior_base = {4'h3, 20'($urandom()), 12'($urandom()), 4'h0};
    tiles_x = (frame_width + 223) / 224;
    tiles_y = (frame_height + 159) / 160;
    memory.delete();
    failing_beats.delete();
    for (int y = 0; y < frame_height; y++) begin
      for (int x = 0; x < frame_width; x++) begin
        record_t record;
        record.u = FLOW_W'($urandom());
        record.v = FLOW_W'($urandom());

        // Give the values next to the ring's codes often
        case ($urandom_range(
            19, 0
        ))
          0: record.u = -16'sd32768;
          1: record.u = -16'sd32767;
          2: record.v = FLOW_W'($urandom_range(1, 0));
          3: begin
            record.u = -16'sd32768;
            record.v = FLOW_W'($urandom_range(1, 0));
          end
          default: ;
        endcase
        record.xi = FLOW_W'($urandom());
        record.conf = ($urandom_range(9, 0) < 2) ? '0 : CONF_W'($urandom_range(255, 1));
        record.flags = 8'($urandom());
        memory[record_addr(x, y)] = record;
      end
    end
    for (int index = 0; index < failures; index++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = record_addr($urandom_range(frame_width - 1, 0), $urandom_range(frame_height - 1, 0));
      failing_beats[{addr[AXI_ADDR_W-1:4], 4'h0}] = 1'b1;
    end
    $display("test: prior %0d x %0d, stride %0d, %0d tiles, %0d failing beats", frame_width,
             frame_height, flow_stride, tiles_x * tiles_y, failing_beats.num());
  endtask

  // Behavioural read stream
  // Commands are answered in order after a random latency, one row of 16-byte beats each.
  always @(negedge clk) begin
    tick <= tick + 1;
    if (!rst_n) begin
      check_cmd.ready  = 1'b0;
      check_beat.valid = 1'b0;
      check_beat.data  = '0;
      pending.delete();
      beat_index = 0;
    end else begin
      // Take a command at the coming edge
      check_cmd.ready = $urandom_range(99, 0) < cmd_ready_percent;
      if (check_cmd.valid && check_cmd.ready) begin
        pending.push_back('{command: check_cmd.data, due: tick + $urandom_range(latency_max, 0)});
        commands_seen++;
      end

      // Drop queued rows on abort, but finish the row in flight
      if (stream_drop) begin
        while (pending.size() > int'(beat_index != 0)) begin
          void'(pending.pop_back());
        end
      end

      check_beat.valid = 1'b0;
      if (pending.size() != 0 && tick >= pending[0].due && $urandom_range(
              99, 0
          ) < beat_percent) begin
        rd_cmd_t command;
        logic [AXI_ADDR_W-1:0] addr;
        int beats;
        command = pending[0].command;
        beats = int'(command.row_bytes) / 16;
        addr = command.base + AXI_ADDR_W'(16 * beat_index);
        check_beat.valid = 1'b1;
        check_beat.data.stream = command.stream;
        check_beat.data.tx = command.tx;
        check_beat.data.ty = command.ty;
        check_beat.data.nbytes = 5'd16;
        check_beat.data.row_last = beat_index == beats - 1;
        check_beat.data.cmd_last = beat_index == beats - 1;
        if (failing_beats.exists(addr)) begin
          check_beat.data.err  = 1'b1;
          check_beat.data.data = '0;
        end else begin
          check_beat.data.err  = 1'b0;
          check_beat.data.data = {read_record(addr + 8), read_record(addr)};
        end
        beats_sent++;
        if (!check_beat.ready) begin
          ready_low++;
        end
        if (beat_index == beats - 1) begin
          void'(pending.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end
  end

  // Compare every tap read exactly FB_TAP_LATENCY cycles after it was issued
  always @(negedge clk) begin
    if (rst_n) begin
      while (expected.size() != 0 && expected[0].due <= tick) begin
        expect_t entry;
        entry = expected.pop_front();
        if (entry.due == tick) begin
          for (int tap = 0; tap < int'(FB_TAPS); tap++) begin
            if (entry.known[tap]) begin
              taps_checked++;
              compare(tap_data[entry.lane][tap] == entry.taps[tap], $sformatf(
                      "lane %0d tap %0d: %h, expected %h",
                      entry.lane,
                      tap,
                      tap_data[entry.lane][tap],
                      entry.taps[tap]
                      ));
            end else begin
              taps_free++;
            end
          end
        end
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Drain stand-in
  bit drain_stop = 1'b0;

  task automatic issue_taps(input int row, input int first_row, input int last_row,
                            input int first_col, input int last_col);
    tap_read = '0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if ($urandom_range(99, 0) < read_percent) begin
        int x;
        int y;
        expect_t entry;
        // Stay mostly within the rows an output row can reach, with its edges often
        case ($urandom_range(
            9, 0
        ))
          0: y = row - REACH;
          1: y = row + REACH;
          2: y = row + $urandom_range(REACH + 2, REACH + 1);
          3: y = row - $urandom_range(REACH + 2, REACH + 1);
          default: y = row + $urandom_range(2 * REACH, 0) - REACH;
        endcase
        case ($urandom_range(
            9, 0
        ))
          0: x = first_col + $urandom_range(2, 0) - 2;
          1: x = last_col + $urandom_range(1, 0) - 1;
          default: x = $urandom_range(last_col, first_col);
        endcase
        y = max2(0, min2(int'(height) - 1, y));
        x = max2(0, min2(int'(width) - 1, x));
        tap_read[lane] = 1'b1;
        tap_x[lane] = DIM_W'(x);
        tap_y[lane] = DIM_W'(y);
        entry.due = tick + FB_TAP_LATENCY;
        entry.lane = lane;
        for (int tap = 0; tap < int'(FB_TAPS); tap++) begin
          int tap_col;
          int tap_row;
          tap_col = x + tap % 2;
          tap_row = y + tap / 2;
          entry.known[tap] = y >= row - REACH && y <= row + REACH && tap_col >= first_col &&
              tap_col <= last_col && tap_row >= first_row && tap_row <= last_row;
          entry.taps[tap] = entry.known[tap] ? prior_tap(tap_col, tap_row) : '0;
        end
        expected.push_back(entry);
      end
    end
  endtask

  // Tell whether a failing beat lies in a tile's window
  function automatic bit window_fails(input int first_row, input int last_row, input int first_col,
                                      input int last_col);
    for (int y = first_row; y <= last_row; y++) begin
      for (int x = first_col; x <= last_col; x += 2) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = record_addr(x, y);
        if (failing_beats.exists({addr[AXI_ADDR_W-1:4], 4'h0})) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic drain_tile(input int tx, input int ty, output bit hung);
    int first_row;
    int last_row;
    int first_col;
    int last_col;
    int core_last;
    int core_cols;
    int wait_count;
    hung = 1'b0;
    tile_window(tx, ty, first_row, last_row, first_col, last_col);
    core_last = min2(int'(height) - 1, 160 * ty + 159);
    core_cols = min2(int'(width), 224 * tx + 224) - 224 * tx;
    wait_cycles($urandom_range(drain_gap_max, 0));
    tile_begin = 1'b1;
    tile_tx = TILE_X_W'(tx);
    tile_ty = TILE_Y_W'(ty);
    wait_cycles(1);
    tile_begin = 1'b0;

    for (int row = 160 * ty; row <= core_last && !drain_stop; row++) begin
      int cycles;
      // Wait for the row's taps
      need_row   = DIM_W'(row);
      wait_count = 0;
      wait_cycles(1);
      while (!need_ready && !drain_stop) begin
        wait_count++;
        if (wait_count > 200000) begin
          compare(1'b0, $sformatf("need_ready for row %0d of tile (%0d, %0d)", row, tx, ty));
          hung = 1'b1;
          return;
        end
        wait_cycles(1);
      end

      // Read taps, then return the row
      cycles = min2(row_cycles_max, (core_cols + 1) / 2);
      for (int cycle = 0; cycle < cycles && !drain_stop; cycle++) begin
        issue_taps(row, first_row, last_row, first_col, last_col);
        wait_cycles(1);
        if ($urandom_range(9, 0) == 0) begin
          tap_read = '0;
          wait_cycles($urandom_range(3, 1));
        end
      end
      tap_read = '0;
      row_done = 1'b1;
      done_row = DIM_W'(row);
      wait_cycles(1);
      row_done = 1'b0;
    end
    if (drain_stop) begin
      return;
    end

    // End the tile once its check beats are in
    wait_count = 0;
    while (!tile_beats_done && !drain_stop) begin
      wait_count++;
      if (wait_count > 200000) begin
        compare(1'b0, $sformatf("tile_beats_done of tile (%0d, %0d)", tx, ty));
        hung = 1'b1;
        return;
      end
      wait_cycles(1);
    end
    if (drain_stop) begin
      return;
    end
    compare(tile_read_err == window_fails(first_row, last_row, first_col, last_col), $sformatf(
            "tile_read_err %0d of tile (%0d, %0d)", tile_read_err, tx, ty));
    tile_end = 1'b1;
    wait_cycles(1);
    tile_end = 1'b0;
  endtask

  task automatic drain_job(output bit hung);
    hung = 1'b0;
    for (int ty = 0; ty < tiles_y && !drain_stop && !hung; ty++) begin
      for (int tx = 0; tx < tiles_x && !drain_stop && !hung; tx++) begin
        drain_tile(tx, ty, hung);
      end
    end
  endtask

  task automatic start_job(input bit enable);
    fb_en = enable;
    start = 1'b1;
    wait_cycles(1);
    start = 1'b0;
  endtask

  function automatic int window_rows_of_job();
    int rows = 0;
    for (int ty = 0; ty < tiles_y; ty++) begin
      for (int tx = 0; tx < tiles_x; tx++) begin
        int first_row;
        int last_row;
        int first_col;
        int last_col;
        tile_window(tx, ty, first_row, last_row, first_col, last_col);
        rows += last_row - first_row + 1;
      end
    end
    return rows;
  endfunction

  // Run one whole job with the check
  task automatic run_job(input string name, input int frame_width, input int frame_height,
                         input int extra, input int failures);
    bit hung;
    int checked_before;
    int wait_count;
    begin_scenario(name);
    make_prior(frame_width, frame_height, extra, failures);
    commands_seen  = 0;
    checked_before = taps_checked;
    start_job(1'b1);
    drain_job(hung);
    wait_count = 0;
    while (!idle && wait_count < 1000) begin
      wait_count++;
      wait_cycles(1);
    end
    wait_cycles(FB_TAP_LATENCY + 1);
    compare(!hung, $sformatf("%s: drain finished", name));
    compare(idle, $sformatf("%s: idle after the last tile", name));
    compare(commands_seen == window_rows_of_job(), $sformatf(
            "%s: %0d check commands for %0d window rows", name, commands_seen, window_rows_of_job()
            ));
    compare(taps_checked > checked_before, $sformatf("%s: taps compared", name));
    $display("test: %s, %0d taps compared", name, taps_checked - checked_before);
    end_scenario(name);
  endtask

  // Job without the check
  task automatic test_disabled();
    int commands_before;
    begin_scenario("job without the check");
    make_prior(200, 100, 0, 0);
    commands_before = commands_seen;
    start_job(1'b0);
    for (int cycle = 0; cycle < 200; cycle++) begin
      compare(idle && !check_cmd.valid && !need_ready, "no ring activity without the check");
      wait_cycles(1);
    end
    compare(commands_seen == commands_before, "no check command without the check");
    end_scenario("job without the check");
  endtask

  // Abort in the middle of a job, then run a job from the same state
  task automatic test_abort(input int index);
    bit hung;
    int delay;
    int wait_count;
    begin_scenario($sformatf("abort %0d", index));
    make_prior(500 + 37 * index, 350, 3, 1);
    latency_max = 120;
    delay = $urandom_range(6000, 50);
    start_job(1'b1);
    fork
      drain_job(hung);
      begin
        wait_cycles(delay);
        drain_stop = 1'b1;
      end
    join
    tap_read = '0;
    row_done = 1'b0;
    tile_begin = 1'b0;
    tile_end = 1'b0;
    abort = 1'b1;
    stream_drop = 1'b1;
    wait_count = 0;
    wait_cycles(1);
    while ((!idle || pending.size() != 0) && wait_count < 2000) begin
      compare(check_beat.ready, "check beat taken during the abort");
      wait_count++;
      wait_cycles(1);
    end
    compare(idle && !check_cmd.valid, $sformatf("abort %0d: idle with no command", index));
    wait_cycles($urandom_range(5, 1));
    compare(idle && !check_cmd.valid && !need_ready, "abort: still idle");
    end_scenario($sformatf("abort %0d", index));
    abort = 1'b0;
    stream_drop = 1'b0;
    drain_stop = 1'b0;
    expected.delete();
    run_job($sformatf("job after abort %0d", index), 300 + 11 * index, 200, 0, 1);
  endtask

  // Reset in the middle of a job, then start a job in the first cycle after reset
  task automatic test_reset(input int index);
    bit hung;
    int delay;
    begin_scenario($sformatf("reset %0d", index));
    make_prior(460, 330, 0, 0);
    delay = $urandom_range(8000, 20);
    start_job(1'b1);
    fork
      drain_job(hung);
      begin
        wait_cycles(delay);
        drain_stop = 1'b1;
      end
    join
    tap_read = '0;
    row_done = 1'b0;
    tile_begin = 1'b0;
    tile_end = 1'b0;
    rst_n = 1'b0;
    wait_cycles($urandom_range(3, 1));
    expected.delete();
    compare(!check_cmd.valid && !need_ready && !tile_beats_done && idle,
            "outputs cleared during reset");
    end_scenario($sformatf("reset %0d", index));
    rst_n = 1'b1;
    drain_stop = 1'b0;
    run_job($sformatf("job in the first cycle after reset %0d", index), 250 + 3 * index, 180, 0, 1);
  endtask

  // Random read stream and drain settings
  task automatic randomize_traffic();
    cmd_ready_percent = 30 + $urandom_range(70, 0);
    beat_percent = 40 + $urandom_range(60, 0);
    latency_max = $urandom_range(200, 0);
    row_cycles_max = $urandom_range(112, 4);
    read_percent = 50 + $urandom_range(50, 0);
    drain_gap_max = $urandom_range(2000, 0);
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    $display("dof_fbring_tb: start, seed %0d", seed);
    wait_cycles(3);
    rst_n = 1'b1;

    // Full-rate stream and drain
    cmd_ready_percent = 100;
    beat_percent = 100;
    latency_max = 0;
    row_cycles_max = 112;
    read_percent = 100;
    drain_gap_max = 0;
    run_job("full rate 480 x 320", 480, 320, 0, 0);

    // Frame sizes with random traffic
    randomize_traffic();
    run_job("32 rows high", 300, 32, 1, 2);
    randomize_traffic();
    run_job("narrow edge column and short band", 460, 200, 0, 3);
    randomize_traffic();
    run_job("one-column edge tile and 26-row band", 225, 170, 2, 2);
    randomize_traffic();
    run_job("smallest frame", 32, 32, 0, 1);
    randomize_traffic();
    run_job("stride above 16 bits", 230, 200, 5000, 2);
    for (int index = 0; index < 3; index++) begin
      randomize_traffic();
      run_job($sformatf("random size %0d", index), $urandom_range(700, 32), $urandom_range(500, 32),
              $urandom_range(4, 0), $urandom_range(4, 0));
    end
    randomize_traffic();
    row_cycles_max = 112;
    read_percent   = 100;
    run_job("slow stream at full drain rate", 700, 400, 0, 2);

    test_disabled();

    for (int index = 0; index < 3; index++) begin
      randomize_traffic();
      test_abort(index);
    end
    for (int index = 0; index < 2; index++) begin
      randomize_traffic();
      test_reset(index);
    end

    begin_scenario("check beats always taken");
    compare(ready_low == 0, $sformatf("%0d check beats refused", ready_low));
    end_scenario("check beats always taken");
    $display("taps compared: %0d", taps_checked);
    $display("taps left free outside the window or the reach: %0d", taps_free);
    wait_cycles(4);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung test
  initial begin
    #200000000;
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
