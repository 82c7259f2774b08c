// Warp unit testbench

module dof_warp_tb;
  import dof_pkg::*;

  localparam int unsigned MAX_WORDS = TILE_PIXELS / FRAME_WORD_PX;
  localparam int unsigned MAX_BEATS = TILE_PIXELS / LANES;
  localparam int unsigned MAX_CASES = 64;
  localparam int unsigned WORD_BITS = $bits(frame_word_t);
  localparam int unsigned PROP_BITS = $bits(flow_beat_t);
  localparam int unsigned BEAT_BITS = $bits(frame_beat_t);
  localparam longint unsigned WATCHDOG_CYCLES = 40_000_000;
  localparam int unsigned PASS_TIMEOUT = 1_000_000;
  localparam int unsigned IDLE_TIMEOUT = 1_000;
  localparam int unsigned QUIET_CYCLES = 32;
  localparam int unsigned STORED_WAIT = 400;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_REPORTS = 6;
  localparam int unsigned FIELDS = 11;

  // An L0 pass must end within the specification's limit, and the warp's share of it is the
  // window fill ahead of one beat a cycle
  localparam int unsigned PASS_LIMIT = 27_000;
  localparam int unsigned FILL_BUDGET = 544;

  typedef enum int {
    STOP_NONE  = 0,
    STOP_ABORT = 1,
    STOP_RESET = 2
  } stop_e;

  typedef struct {
    string name;
    int level;
    int kind;
    int warp;
    int word_count;
    int prop_count;
    int beat_count;
    int col_first[LEVELS];
    int col_last[LEVELS];
    int row_first[LEVELS];
    int row_last[LEVELS];
    int words_percent;
    int prop_percent;
    int ready_percent;
    stop_e stop_kind;
    int stop_at;
    int chained;
    int job_start;
  } case_t;

  string field_names[FIELDS] = '{
      "row/col",
      "prev",
      "cur",
      "next",
      "bad",
      "raw_bad",
      "up",
      "vp",
      "xp",
      "warp_invalid",
      "eol/eop"
  };

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Unit under test
  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(frame_word_t)
  ) words (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(flow_beat_t)
  ) prop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(frame_beat_t)
  ) frame (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dof_warp u_warp (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.warp),
      .pass (pass.unit),
      .words(words.dst),
      .prop (prop.dst),
      .frame(frame.src)
  );

  // Case data
  case_t cases[MAX_CASES];
  int case_count;
  logic [WORD_BITS-1:0] words_memory[MAX_WORDS];
  logic [PROP_BITS-1:0] prop_memory[MAX_BEATS];
  logic [BEAT_BITS-1:0] expect_memory[MAX_BEATS];
  int word_count;
  int prop_count;
  int beat_count;
  int words_percent;
  int prop_percent;
  int ready_percent;
  logic driving;
  logic restart;
  logic ignoring;
  logic reset_offer;

  // Drive the frame words
  // In reset the source keeps a word on offer, so an acceptance in reset is seen.
  int words_index;

  always @(posedge clk) begin
    automatic int next_index = words_index;
    if (rst_n && words.valid && words.ready) begin
      next_index++;
    end
    if (restart) begin
      next_index = 0;
    end
    words_index <= next_index;
    if (!rst_n) begin
      words.valid <= reset_offer;
      words.data  <= frame_word_t'(words_memory[0]);
    end else if (!driving || restart || next_index >= word_count) begin
      words.valid <= 1'b0;
    end else if (!words.valid || words.ready) begin
      words.valid <= $urandom_range(99) < words_percent;
      words.data  <= frame_word_t'(words_memory[next_index]);
    end
  end

  // Drive the propagation flow
  int prop_index;

  always @(posedge clk) begin
    automatic int next_index = prop_index;
    if (rst_n && prop.valid && prop.ready) begin
      next_index++;
    end
    if (restart) begin
      next_index = 0;
    end
    prop_index <= next_index;
    if (!rst_n) begin
      prop.valid <= reset_offer;
      prop.data  <= flow_beat_t'(prop_memory[0]);
    end else if (!driving || restart || next_index >= prop_count) begin
      prop.valid <= 1'b0;
    end else if (!prop.valid || prop.ready) begin
      prop.valid <= $urandom_range(99) < prop_percent;
      prop.data  <= flow_beat_t'(prop_memory[next_index]);
    end
  end

  // Read a flow field as a signed number
  function automatic int flow_value(input logic [FLOW_W-1:0] value);
    return int'(signed'(value));
  endfunction

  // Report one mismatching beat field by field
  task automatic report_beat(input int index, input frame_beat_t seen, input frame_beat_t expected);
    $display("warp_tb:   beat %0d row %0d col %0d differs", index, expected.row, expected.col);
    if (seen.row != expected.row || seen.col != expected.col) begin
      $display("warp_tb:     row/col expected %0d/%0d seen %0d/%0d", expected.row, expected.col,
               seen.row, seen.col);
    end
    if (seen.eol != expected.eol || seen.eop != expected.eop) begin
      $display("warp_tb:     eol/eop expected %b%b seen %b%b", expected.eol, expected.eop,
               seen.eol, seen.eop);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      $display("warp_tb:     lane %0d (col %0d) up %0d vp %0d:", lane, int'(expected.col) + lane,
               flow_value(expected.up[lane]), flow_value(expected.vp[lane]));
      if (seen.prev[lane] !== expected.prev[lane]) begin
        $display("warp_tb:       prev expected %0d seen %0d", expected.prev[lane], seen.prev[lane]);
      end
      if (seen.cur[lane] !== expected.cur[lane]) begin
        $display("warp_tb:       cur expected %0d seen %0d", expected.cur[lane], seen.cur[lane]);
      end
      if (seen.next[lane] !== expected.next[lane]) begin
        $display("warp_tb:       next expected %0d seen %0d", expected.next[lane], seen.next[lane]);
      end
      if (seen.bad[lane] !== expected.bad[lane]) begin
        $display("warp_tb:       bad expected %b seen %b", expected.bad[lane], seen.bad[lane]);
      end
      if (seen.raw_bad[lane] !== expected.raw_bad[lane]) begin
        $display("warp_tb:       raw_bad expected %b seen %b", expected.raw_bad[lane],
                 seen.raw_bad[lane]);
      end
      if (seen.warp_invalid[lane] !== expected.warp_invalid[lane]) begin
        $display("warp_tb:       warp_invalid expected %b seen %b", expected.warp_invalid[lane],
                 seen.warp_invalid[lane]);
      end
      if (seen.up[lane] !== expected.up[lane] || seen.vp[lane] !== expected.vp[lane] ||
          seen.xp[lane] !== expected.xp[lane]) begin
        $display("warp_tb:       up/vp/xp expected %0d/%0d/%0d seen %0d/%0d/%0d", flow_value(
                 expected.up[lane]), flow_value(expected.vp[lane]), flow_value(expected.xp[lane]),
                 flow_value(seen.up[lane]), flow_value(seen.vp[lane]), flow_value(seen.xp[lane]));
      end
    end
  endtask

  // Take and compare output beats
  int out_index;
  int mismatches;
  int extra_beats;
  int ignored_beats;
  int reports;
  int field_errors[FIELDS];
  longint unsigned start_cycle;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;

  always @(posedge clk) begin
    automatic frame_beat_t seen;
    automatic frame_beat_t expected;
    automatic logic [FIELDS-1:0] differs;
    if (!rst_n) begin
      frame.ready <= 1'b1;
    end else begin
      frame.ready <= $urandom_range(99) < ready_percent;
    end
    if (pass.start) begin
      start_cycle <= cycle;
    end
    if (restart) begin
      out_index <= 0;
      mismatches <= 0;
      extra_beats <= 0;
      ignored_beats <= 0;
      reports <= 0;
      for (int i = 0; i < FIELDS; i++) begin
        field_errors[i] <= 0;
      end
    end else if (rst_n && frame.valid && frame.ready) begin
      seen = frame.data;
      if (ignoring) begin
        ignored_beats <= ignored_beats + 1;
      end else if (out_index >= beat_count) begin
        extra_beats <= extra_beats + 1;
        if (reports < MAX_REPORTS) begin
          reports <= reports + 1;
          $display("warp_tb:   extra beat %0d at row %0d col %0d", out_index, seen.row, seen.col);
        end
      end else begin
        expected = frame_beat_t'(expect_memory[out_index]);
        differs = '0;
        differs[0] = seen.row !== expected.row || seen.col !== expected.col;
        differs[1] = seen.prev !== expected.prev;
        differs[2] = seen.cur !== expected.cur;
        differs[3] = seen.next !== expected.next;
        differs[4] = seen.bad !== expected.bad;
        differs[5] = seen.raw_bad !== expected.raw_bad;
        differs[6] = seen.up !== expected.up;
        differs[7] = seen.vp !== expected.vp;
        differs[8] = seen.xp !== expected.xp;
        differs[9] = seen.warp_invalid !== expected.warp_invalid;
        differs[10] = seen.eol !== expected.eol || seen.eop !== expected.eop;
        if (differs != '0) begin
          mismatches <= mismatches + 1;
          for (int i = 0; i < FIELDS; i++) begin
            if (differs[i]) begin
              field_errors[i] <= field_errors[i] + 1;
            end
          end
          if (reports < MAX_REPORTS) begin
            reports <= reports + 1;
            report_beat(out_index, seen, expected);
          end
        end
      end
      if (out_index == 0) begin
        first_beat_cycle <= cycle;
      end
      last_beat_cycle <= cycle;
      if (!ignoring) begin
        out_index <= out_index + 1;
      end
    end
  end

  // Check the port rules
  // Nothing is accepted or offered past the first edge of reset, the offered beat is held until
  // taken, and the unit never reports idle while it holds input whose beats are still to come.
  // Every word carries four beats and every prop beat one.
  logic in_reset;
  logic held_valid;
  frame_beat_t held_data;
  int reset_errors;
  int hold_errors;
  int unknown_errors;
  int idle_errors;

  always @(posedge clk) begin
    automatic int taken;
    in_reset   <= !rst_n;
    held_valid <= rst_n && frame.valid && !frame.ready && !job.abort;
    held_data  <= frame.data;
    taken = (rst_n && frame.valid && frame.ready) ? 1 : 0;
    if (restart) begin
      reset_errors <= 0;
      hold_errors <= 0;
      unknown_errors <= 0;
      idle_errors <= 0;
    end else if (!rst_n) begin
      if (in_reset && ((words.valid && words.ready) || (prop.valid && prop.ready) || frame.valid))
      begin
        reset_errors <= reset_errors + 1;
        if (reset_errors == 0) begin
          $display("warp_tb:   in reset: word taken %b, prop beat taken %b, frame valid %b",
                   words.valid && words.ready, prop.valid && prop.ready, frame.valid);
        end
      end
    end else begin
      if ($isunknown(
              frame.valid
          ) || $isunknown(
              words.ready
          ) || $isunknown(
              prop.ready
          ) || $isunknown(
              job.warp_idle
          )) begin
        unknown_errors <= unknown_errors + 1;
      end
      if (held_valid && !job.abort && (!frame.valid || frame.data !== held_data)) begin
        hold_errors <= hold_errors + 1;
        if (hold_errors == 0) begin
          $display("warp_tb:   offered frame beat withdrawn or changed before it was taken");
        end
      end
      if (!ignoring && job.warp_idle && (words_index * (FRAME_WORD_PX / LANES) > out_index + taken ||
                                         prop_index > out_index + taken)) begin
        idle_errors <= idle_errors + 1;
        if (idle_errors == 0) begin
          $display(
              "warp_tb:   warp_idle high holding %0d words and %0d prop beats with %0d beats out",
              words_index, prop_index, out_index);
        end
      end
    end
  end

  // Stop a run that hangs
  int passed;
  int failed;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("warp_tb: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Read the case list
  task automatic read_cases(input string folder);
    int file;
    int fields;
    int widths[3];
    int stop_kind;
    file = $fopen({folder, "/cases.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "warp_tb: cannot open %s/cases.txt", folder);
    end
    fields = $fscanf(file, "%d %d %d %d", widths[0], widths[1], widths[2], case_count);
    if (fields != 4 || case_count > MAX_CASES) begin
      $fatal(1, "warp_tb: the header of %s/cases.txt is malformed", folder);
    end
    if (widths[0] != WORD_BITS || widths[1] != PROP_BITS || widths[2] != BEAT_BITS) begin
      $fatal(1, "warp_tb: case widths %0d %0d %0d, package widths %0d %0d %0d", widths[0],
             widths[1], widths[2], WORD_BITS, PROP_BITS, BEAT_BITS);
    end
    for (int i = 0; i < case_count; i++) begin
      fields = $fscanf(
          file,
          "%s %d %d %d %d %d %d",
          cases[i].name,
          cases[i].level,
          cases[i].kind,
          cases[i].warp,
          cases[i].word_count,
          cases[i].prop_count,
          cases[i].beat_count
      );
      for (int level = 0; level < LEVELS; level++) begin
        fields += $fscanf(
            file,
            "%d %d %d %d",
            cases[i].col_first[level],
            cases[i].col_last[level],
            cases[i].row_first[level],
            cases[i].row_last[level]
        );
      end
      fields += $fscanf(
          file,
          "%d %d %d %d %d %d %d",
          cases[i].words_percent,
          cases[i].prop_percent,
          cases[i].ready_percent,
          stop_kind,
          cases[i].stop_at,
          cases[i].chained,
          cases[i].job_start
      );
      if (fields != 7 + 4 * LEVELS + 7) begin
        $fatal(1, "warp_tb: case %0d of %s/cases.txt is malformed", i, folder);
      end
      cases[i].stop_kind = stop_e'(stop_kind);
    end
    $fclose(file);
  endtask

  // Check that the stimulus and the expected beats describe the same pixels
  // This guards the packing of the case files, so a layout slip fails here and not in the unit.
  task automatic check_stimulus(input case_t settings);
    int width;
    frame_word_t word;
    flow_beat_t flow;
    frame_beat_t beat;
    int broken;
    width  = TILE_W >> settings.level;
    broken = 0;
    for (int i = 0; i < settings.word_count; i++) begin
      word = frame_word_t'(words_memory[i]);
      if (int'(word.row) != i / (width / FRAME_WORD_PX) ||
          int'(word.col) != (i % (width / FRAME_WORD_PX)) * FRAME_WORD_PX ||
          word.eop != (i == settings.word_count - 1)) begin
        broken++;
      end
    end
    for (int i = 0; i < settings.beat_count; i++) begin
      beat = frame_beat_t'(expect_memory[i]);
      word = frame_word_t'(words_memory[i/(FRAME_WORD_PX/LANES)]);
      if (int'(beat.row) != i / (width / LANES) || int'(beat.col) != (i % (width / LANES)) * LANES)
      begin
        broken++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int pixel = int'(beat.col) % FRAME_WORD_PX + lane;
        if (beat.cur[lane] != word.sample[1][pixel]) broken++;
        for (int f = 0; f < 3; f++) begin
          if (beat.raw_bad[lane][f] != word.bad[f][pixel]) broken++;
        end
        if (settings.warp == 0 && (beat.prev[lane] != word.sample[0][pixel] ||
                                   beat.next[lane] != word.sample[2][pixel])) begin
          broken++;
        end
      end
      if (settings.prop_count > 0) begin
        flow = flow_beat_t'(prop_memory[i]);
        for (int lane = 0; lane < LANES; lane++) begin
          if (flow.f[lane].u != beat.up[lane] || flow.f[lane].v != beat.vp[lane] ||
              flow.f[lane].x != beat.xp[lane]) begin
            broken++;
          end
        end
        if (flow.row != beat.row || flow.col != beat.col || flow.eol != beat.eol ||
            flow.eop != beat.eop) begin
          broken++;
        end
      end
    end
    if (broken != 0) begin
      $fatal(1, "warp_tb: case %s: %0d inconsistencies between stimulus and expected beats",
             settings.name, broken);
    end
  endtask

  // Apply reset with a word still on offer
  task automatic apply_reset();
    rst_n = 1'b0;
    reset_offer = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 reset_offer = 1'b0;
    @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // Wait for the unit to report idle
  task automatic wait_idle(output logic reached);
    reached = 1'b0;
    for (int i = 0; i < IDLE_TIMEOUT; i++) begin
      @(posedge clk);
      #0.5;
      if (job.warp_idle === 1'b1) begin
        reached = 1'b1;
        break;
      end
    end
  endtask

  // Watch that no beat is offered and the unit stays idle
  task automatic wait_quiet(output logic quiet);
    quiet = 1'b1;
    for (int i = 0; i < QUIET_CYCLES; i++) begin
      @(posedge clk);
      #0.5;
      if (frame.valid !== 1'b0 || job.warp_idle !== 1'b1) begin
        quiet = 1'b0;
      end
    end
  endtask

  // Pulse the job start
  task automatic start_job();
    job.start = 1'b1;
    @(posedge clk);
    #0.5 job.start = 1'b0;
    repeat (2) @(posedge clk);
    #0.5;
  endtask

  // Run one case
  task automatic run_case(input string folder, input int index, input logic next_chained,
                          output logic ok);
    case_t settings;
    string prefix;
    logic idle;
    logic quiet;
    int waited;
    int cycles;
    logic later;
    settings = cases[index];
    prefix   = $sformatf("%s/case%0d", folder, index);
    if (settings.word_count > 0) begin
      $readmemh({prefix, "_words.hex"}, words_memory, 0, settings.word_count - 1);
    end
    if (settings.prop_count > 0) begin
      $readmemh({prefix, "_prop.hex"}, prop_memory, 0, settings.prop_count - 1);
    end
    if (settings.beat_count > 0) begin
      $readmemh({prefix, "_exp.hex"}, expect_memory, 0, settings.beat_count - 1);
    end
    check_stimulus(settings);
    $display(
        "warp_tb: case %0d %s: level %0d, kind %0d, warp %0d, %0dx%0d, words %0d%%, prop %0d%%, ready %0d%%",
        index, settings.name, settings.level, settings.kind, settings.warp,
        TILE_W >> settings.level, TILE_H >> settings.level, settings.words_percent,
        settings.prop_percent, settings.ready_percent);
    if (settings.chained == 1) begin
      $display("warp_tb:   starts in the cycle after the previous pass's last beat");
    end else if (settings.chained == 2) begin
      $display("warp_tb:   job starts in the first cycle after the reset");
    end

    // Settle between unchained passes
    // A case chained to a reset takes its job start in the first cycle after the reset.
    if (settings.chained == 0) begin
      @(posedge clk);
      #0.5 driving = 1'b0;
      repeat (2) @(posedge clk);
      #0.5;
    end
    if (settings.chained != 1 && settings.job_start != 0) begin
      start_job();
    end

    // Start the pass
    restart = 1'b1;
    driving = 1'b0;
    ignoring = 1'b0;
    word_count = settings.word_count;
    prop_count = settings.prop_count;
    beat_count = settings.beat_count;
    words_percent = settings.words_percent;
    prop_percent = settings.prop_percent;
    ready_percent = settings.ready_percent;
    pass.pass = '0;
    pass.pass.kind = pass_kind_e'(settings.kind);
    // A pass chained to one of its own level is the level's later pass
    later = index > 0 && settings.chained == 1 && cases[index-1].level == settings.level;
    pass.pass.src = settings.warp == 0 ? SRC_ZERO : later ? SRC_ARRAY : SRC_UPSAMPLE;
    if (settings.kind == int'(PASS_MEASURE)) begin
      pass.pass.src = SRC_PRIOR;
    end
    pass.pass.level = 2'(settings.level);
    pass.pass.pass_index = later ? 4'd2 : 4'd1;
    pass.pass.first_of_level = !later;
    pass.pass.warp = settings.warp != 0;
    pass.pass.omega = OMEGA_1_75;
    pass.desc = '0;
    pass.desc.tag = 16'h5a17;
    for (int level = 0; level < LEVELS; level++) begin
      pass.desc.col_first[level] = COL_W'(settings.col_first[level]);
      pass.desc.col_last[level] = COL_W'(settings.col_last[level]);
      pass.desc.row_first[level] = ROW_W'(settings.row_first[level]);
      pass.desc.row_last[level] = ROW_W'(settings.row_last[level]);
      pass.desc.core_count[level] =
          COUNT_W'((settings.col_last[level] - settings.col_first[level] + 1) *
                   (settings.row_last[level] - settings.row_first[level] + 1));
    end
    pass.start = 1'b1;
    @(posedge clk);
    #0.5;
    restart = 1'b0;
    pass.start = 1'b0;
    driving = 1'b1;

    // Interrupt the pass
    if (settings.stop_kind != STOP_NONE) begin
      repeat (settings.stop_at) @(posedge clk);
      #0.5;
      driving  = 1'b0;
      ignoring = 1'b1;
      if (settings.stop_kind == STOP_ABORT) begin
        job.abort = 1'b1;
        $display("warp_tb:   abort after %0d cycles and %0d checked beats", settings.stop_at,
                 out_index);
        wait_idle(idle);
        repeat (4) @(posedge clk);
        #0.5 job.abort = 1'b0;
      end else begin
        $display("warp_tb:   reset after %0d cycles and %0d checked beats", settings.stop_at,
                 out_index);
        apply_reset();
        if (next_chained) begin
          ok = mismatches == 0 && reset_errors == 0 && hold_errors == 0 && unknown_errors == 0;
          $display(
              "warp_tb: case %0d %s %s: %0d beats checked before the reset, port errors %0d/%0d/%0d",
              index, settings.name, ok ? "passed" : "failed", out_index, reset_errors, hold_errors,
              unknown_errors);
          return;
        end
        wait_idle(idle);
      end
      wait_quiet(quiet);
      ok = idle && quiet && mismatches == 0 && extra_beats == 0 && reset_errors == 0 &&
          hold_errors == 0 && unknown_errors == 0 && idle_errors == 0;
      $display(
          "warp_tb: case %0d %s %s: idle %0b, quiet %0b, %0d beats checked before the stop with %0d mismatches, %0d dropped after it, port errors %0d/%0d/%0d/%0d",
          index, settings.name, ok ? "passed" : "failed", idle, quiet, out_index, mismatches,
          ignored_beats, reset_errors, hold_errors, unknown_errors, idle_errors);
      return;
    end

    // Wait for every beat of the pass
    waited = 0;
    if (settings.beat_count == 0) begin
      repeat (STORED_WAIT) @(posedge clk);
      #0.5;
    end else begin
      while (out_index < settings.beat_count && waited < PASS_TIMEOUT) begin
        @(posedge clk);
        #0.5;
        waited++;
      end
    end
    ok = 1'b1;
    if (out_index < settings.beat_count) begin
      $display(
          "warp_tb:   timeout with %0d of %0d beats, %0d of %0d words and %0d of %0d prop beats taken",
          out_index, settings.beat_count, words_index, settings.word_count, prop_index,
          settings.prop_count);
      ok = 1'b0;
    end

    // Leave the unit busy when the next pass follows at once
    if (next_chained) begin
      idle  = 1'b1;
      quiet = 1'b1;
    end else begin
      wait_idle(idle);
      wait_quiet(quiet);
    end
    if (words_index != settings.word_count || prop_index != settings.prop_count) begin
      $display("warp_tb:   %0d of %0d words and %0d of %0d prop beats taken", words_index,
               settings.word_count, prop_index, settings.prop_count);
      ok = 1'b0;
    end
    if (mismatches != 0) begin
      $display("warp_tb:   %0d of %0d beats differ", mismatches, settings.beat_count);
      for (int i = 0; i < FIELDS; i++) begin
        if (field_errors[i] != 0) begin
          $display("warp_tb:     %0d beats with %s wrong", field_errors[i], field_names[i]);
        end
      end
      ok = 1'b0;
    end
    if (extra_beats != 0) begin
      $display("warp_tb:   %0d beats beyond the pass", extra_beats);
      ok = 1'b0;
    end
    if (!idle) begin
      $display("warp_tb:   warp_idle not reported within %0d cycles of the pass end", IDLE_TIMEOUT);
      ok = 1'b0;
    end
    if (!quiet) begin
      $display("warp_tb:   frame beat offered or busy after the pass");
      ok = 1'b0;
    end
    if (reset_errors != 0 || hold_errors != 0 || unknown_errors != 0 || idle_errors != 0) begin
      $display("warp_tb:   port errors: reset %0d, hold %0d, unknown %0d, idle %0d", reset_errors,
               hold_errors, unknown_errors, idle_errors);
      ok = 1'b0;
    end

    // Measure a full-rate pass
    if (settings.beat_count > 0 && out_index == settings.beat_count) begin
      cycles = int'(last_beat_cycle - start_cycle);
      if (settings.words_percent == 100 && settings.prop_percent == 100 &&
          settings.ready_percent == 100) begin
        $display(
            "warp_tb:   full rate: %0d cycles from pass start to the last beat, first beat after %0d",
            cycles, int'(first_beat_cycle - start_cycle));
        if (settings.level == 0 && settings.warp != 0) begin
          $display(
              "warp_tb:   L0 warp budget about %0d (%0d fill and one beat a cycle), %0d over it",
              FILL_BUDGET + settings.beat_count, FILL_BUDGET,
              cycles - int'(FILL_BUDGET + settings.beat_count));
        end
        if (settings.level == 0 && cycles > PASS_LIMIT) begin
          $display("warp_tb:   the warp alone exceeds the %0d-cycle L0 pass limit", PASS_LIMIT);
          ok = 1'b0;
        end
      end else begin
        $display("warp_tb:   %0d cycles from pass start to the last beat", cycles);
      end
    end
    $display("warp_tb: case %0d %s %s (%0d beats)", index, settings.name, ok ? "passed" : "failed",
             out_index);
  endtask

  // Run every case
  initial begin
    string folder;
    int seed;
    logic ok;
    logic idle;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    restart = 1'b1;
    driving = 1'b0;
    ignoring = 1'b0;
    reset_offer = 1'b0;
    word_count = 0;
    prop_count = 0;
    beat_count = 0;
    words_percent = 100;
    prop_percent = 100;
    ready_percent = 100;
    job.start = 1'b0;
    job.abort = 1'b0;
    job.job = '0;
    job.par = '0;
    job.par.levels = 2'd3;
    pass.start = 1'b0;
    pass.pass = '0;
    pass.desc = '0;
    if (!$value$plusargs("cases=%s", folder)) begin
      $fatal(1, "warp_tb: +cases=<folder> is required");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("warp_tb: seed %0d, cases from %s", seed, folder);
    read_cases(folder);
    @(posedge clk);
    #0.5 restart = 1'b0;
    apply_reset();

    // Idle out of reset
    wait_idle(idle);
    if (idle && reset_errors == 0 && unknown_errors == 0) begin
      passed++;
      $display("warp_tb: idle after reset passed");
    end else begin
      failed++;
      $display("warp_tb: idle after reset failed");
    end

    for (int i = 0; i < case_count; i++) begin
      run_case(folder, i, i + 1 < case_count && cases[i+1].chained != 0, ok);
      if (ok) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
