// Pyramid unit testbench

module dof_pyr_tb;
  import dof_pkg::*;

  localparam int unsigned FRAME_AW = 1 + 2 + FRAME_ADDR_W;
  localparam int unsigned COARSE_AW = 1 + 2 + CFRAME_ADDR_W;
  localparam int unsigned TILE_COARSE_WORDS = 3 * CFRAME_WORDS;
  localparam int unsigned L1_WORDS_PER_ROW = L1_W / FRAME_WORD_PX;
  localparam int unsigned L2_WORDS_PER_ROW = L2_W / FRAME_WORD_PX;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned DONE_TIMEOUT = 60_000;
  localparam int unsigned ABORT_IDLE_TIMEOUT = 20_000;
  localparam int unsigned IDLE_TIMEOUT = 64;
  localparam int unsigned IDLE_LAG = 4;
  localparam int unsigned LEVELS1_WAIT = 4_000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_REPORTS = 6;

  typedef enum int {
    MODE_NORMAL  = 0,
    MODE_OVERLAP = 1,
    MODE_ABORT   = 2,
    MODE_RESET   = 3
  } mode_e;

  typedef struct {
    string name;
    int depth12;
    int mask_en;
    int sat8;
    int sat12;
    int levels;
    int write_pct;
    int frame_ready_pct;
    int coarse_ready_pct;
    mode_e mode;
    int stop_at;
    int first_bank;
    int same_bank_after_stop;
    int tiles;
  } case_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("pyr_tb: FAIL watchdog expired at cycle %0d", cycle);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // Unit under test
  dof_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(FRAME_AW),
      .DW(FRAME_WORD_W)
  ) frame_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_mem_port_if #(
      .AW(COARSE_AW),
      .DW(CFRAME_WORD_W)
  ) coarse_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic planes_done;

  dof_pyr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job_bus.pyr),
      .frame_wr   (frame_wr.mon),
      .coarse_wr  (coarse_wr.client),
      .planes_done(planes_done)
  );

  // Case settings and counters
  case_t settings;
  string cases_dir;
  int passed = 0;
  int failed = 0;
  int errors;
  int reports;
  int stray_writes;
  int stray_done;
  int abort_writes;
  int abort_done;
  bit aborting;
  bit expect_idle;
  bit in_reset_check;

  // Scoreboard of the tile loading in each bank
  logic [CFRAME_WORD_W-1:0] expect_word[2][TILE_COARSE_WORDS];
  bit seen[2][TILE_COARSE_WORDS];
  bit wanted[2][TILE_COARSE_WORDS];
  bit active[2];
  int tile_index[2];
  int tile_writes[2];
  int tile_mismatches[2];
  int tile_duplicates[2];
  int tile_bad_addr[2];
  longint unsigned last_coarse_cycle[2];
  longint unsigned last_frame_cycle[2];
  int done_order[$];

  // Loader writes of the current tile
  logic [2+FRAME_ADDR_W-1:0] stim_addr[$];
  logic [FRAME_WORD_W-1:0] stim_data[$];

  // Record a failure
  function automatic void fail(string text);
    errors++;
    if (reports < MAX_REPORTS) begin
      $display("  error at cycle %0d: %s", cycle, text);
    end
    reports++;
  endfunction

  // Describe a coarse word address
  function automatic string word_name(int sel, int cword);
    if (cword < CFRAME_L2_BASE) begin
      return $sformatf(
          "frame %0d L1 row %0d wordcol %0d",
          sel,
          cword / L1_WORDS_PER_ROW,
          cword % L1_WORDS_PER_ROW
      );
    end
    return $sformatf(
        "frame %0d L2 row %0d wordcol %0d",
        sel,
        (cword - CFRAME_L2_BASE) / L2_WORDS_PER_ROW,
        (cword - CFRAME_L2_BASE) % L2_WORDS_PER_ROW
    );
  endfunction

  // Describe the pixels of a word that differ
  function automatic string pixel_diff(logic [CFRAME_WORD_W-1:0] expected,
                                       logic [CFRAME_WORD_W-1:0] seen_word);
    string text = "";
    for (int p = 0; p < FRAME_WORD_PX; p++) begin
      logic [CFRAME_PX_W-1:0] e = expected[CFRAME_PX_W*p+:CFRAME_PX_W];
      logic [CFRAME_PX_W-1:0] s = seen_word[CFRAME_PX_W*p+:CFRAME_PX_W];
      if (e !== s) begin
        text = {
          text,
          $sformatf(
              " px%0d exp bad %0b sample %0d, seen bad %0b sample %0d;",
              p,
              e[SAMPLE_W],
              e[SAMPLE_W-1:0],
              s[SAMPLE_W],
              s[SAMPLE_W-1:0]
          )
        };
      end
    end
    return text;
  endfunction

  // Ready of the tile memory on the loader port
  always @(posedge clk) begin
    frame_wr.req_ready <= rst_n && ($urandom_range(99) < settings.frame_ready_pct);
  end

  // Ready of the tile memory on the coarse port
  // dof_tmem accepts every coarse write and the pyramid cannot slow the loader, so the cases keep
  // ready high; the coarse_ready plusarg and the stall bursts probe the pyramid's queues by hand.
  int stall_left = 0;
  bit stall_bursts = 1'b1;
  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      coarse_wr.req_ready <= 1'b0;
    end else if (settings.coarse_ready_pct < 100 && stall_bursts && $urandom_range(999) < 5) begin
      stall_left <= $urandom_range(24, 4);
      coarse_wr.req_ready <= 1'b0;
    end else begin
      coarse_wr.req_ready <= rst_n && ($urandom_range(99) < settings.coarse_ready_pct);
    end
  end

  assign coarse_wr.rsp_valid = 1'b0;
  assign coarse_wr.rsp_rdata = '0;
  assign frame_wr.rsp_valid  = 1'b0;
  assign frame_wr.rsp_rdata  = '0;

  // Check every accepted coarse write against the bank's expected planes
  task automatic check_coarse_write();
    logic bank;
    logic [1:0] sel;
    logic [CFRAME_ADDR_W-1:0] cword;
    int index;
    {bank, sel, cword} = coarse_wr.req_addr;
    if (aborting) begin
      abort_writes++;
      return;
    end
    if (!active[bank]) begin
      stray_writes++;
      fail($sformatf(
           "coarse write to bank %0d with no tile loading: sel %0d cword %0d", bank, sel, cword));
      return;
    end
    last_coarse_cycle[bank] = cycle;
    if (coarse_wr.req_we !== 1'b1) begin
      tile_bad_addr[bank]++;
      fail($sformatf("coarse request with req_we %b", coarse_wr.req_we));
      return;
    end
    if (sel > 2'd2 || cword >= CFRAME_ADDR_W'(CFRAME_WORDS)) begin
      tile_bad_addr[bank]++;
      fail($sformatf("coarse write outside the planes: bank %0d sel %0d cword %0d", bank, sel, cword
           ));
      return;
    end
    index = int'(sel) * CFRAME_WORDS + int'(cword);
    if (seen[bank][index]) begin
      tile_duplicates[bank]++;
      fail($sformatf(
           "tile %0d: %s written twice", tile_index[bank], word_name(int'(sel), int'(cword))));
      return;
    end
    seen[bank][index] = 1'b1;
    tile_writes[bank]++;
    if (!wanted[bank][index]) begin
      tile_bad_addr[bank]++;
      fail($sformatf(
           "tile %0d: %s written but not expected",
           tile_index[bank],
           word_name(
               int'(sel), int'(cword)
           )
           ));
      return;
    end
    if (coarse_wr.req_wdata !== expect_word[bank][index]) begin
      tile_mismatches[bank]++;
      fail($sformatf(
           "tile %0d: %s differs:%s",
           tile_index[bank],
           word_name(
               int'(sel), int'(cword)
           ),
           pixel_diff(
               expect_word[bank][index], coarse_wr.req_wdata
           )
           ));
    end
  endtask

  // Close the oldest loading tile on planes_done
  task automatic close_tile(logic bank, string why);
    int missing = 0;
    int shown = 0;
    for (int index = 0; index < TILE_COARSE_WORDS; index++) begin
      if (!seen[bank][index] && wanted[bank][index]) begin
        missing++;
        if (shown < 3) begin
          shown++;
          fail($sformatf(
               "tile %0d: %s not written by %s",
               tile_index[bank],
               word_name(
                   index / CFRAME_WORDS, index % CFRAME_WORDS
               ),
               why
               ));
        end
      end
    end
    $display(
        "pyr_tb: tile %0d in bank %0d closed by %s at cycle %0d: %0d writes, %0d missing, %0d mismatches, %0d duplicates, %0d bad addresses, last coarse write at %0d, last loader write at %0d",
        tile_index[bank], bank, why, cycle, tile_writes[bank], missing, tile_mismatches[bank],
        tile_duplicates[bank], tile_bad_addr[bank], last_coarse_cycle[bank],
        last_frame_cycle[bank]);
    if (missing != 0 && why == "planes_done") begin
      fail($sformatf("tile %0d: planes_done with %0d words missing", tile_index[bank], missing));
    end
    active[bank] = 1'b0;
  endtask

  // Monitor the unit's outputs
  logic held_valid;
  logic [COARSE_AW-1:0] held_addr;
  logic [CFRAME_WORD_W-1:0] held_data;
  logic held_abort;
  bit idle_armed;
  longint unsigned last_loader_write;
  int reset_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      held_valid <= 1'b0;
      idle_armed = 1'b0;
      if (in_reset_check && reset_cycles > 1) begin
        if (coarse_wr.req_valid !== 1'b0) fail("coarse_wr.req_valid high in reset");
        if (planes_done !== 1'b0) fail("planes_done high in reset");
      end
    end else begin
      reset_cycles = 0;

      // Loader writes
      if (frame_wr.req_valid && frame_wr.req_ready) begin
        last_loader_write = cycle;
        idle_armed = 1'b0;
        last_frame_cycle[frame_wr.req_addr[FRAME_AW-1]] = cycle;
      end

      // Request held while stalled
      if (held_valid && !held_abort && !job_bus.abort) begin
        if (coarse_wr.req_valid !== 1'b1) begin
          fail("coarse request withdrawn while req_ready was low");
        end else if (coarse_wr.req_addr !== held_addr || coarse_wr.req_wdata !== held_data) begin
          fail("coarse request changed while req_ready was low");
        end
      end
      held_valid <= coarse_wr.req_valid && !coarse_wr.req_ready;
      held_addr  <= coarse_wr.req_addr;
      held_data  <= coarse_wr.req_wdata;
      held_abort <= job_bus.abort;

      // Idle indication
      if (coarse_wr.req_valid === 1'b1 && job_bus.pyr_idle === 1'b1) begin
        fail("pyr_idle high with a coarse request pending");
      end
      if (idle_armed && (coarse_wr.req_valid === 1'b1 || planes_done === 1'b1)) begin
        fail("coarse activity after pyr_idle with no loader write since");
      end
      if (expect_idle && job_bus.pyr_idle !== 1'b1) begin
        fail("pyr_idle low on a one-level job");
      end
      if (job_bus.pyr_idle === 1'b1 && cycle > last_loader_write + longint'(IDLE_LAG))
        idle_armed = 1'b1;

      // Coarse writes
      if (coarse_wr.req_valid === 1'b1 && coarse_wr.req_ready) check_coarse_write();
      if (coarse_wr.req_valid === 1'bx || planes_done === 1'bx) fail("unknown output value");

      // Plane completion
      if (planes_done === 1'b1) begin
        if (aborting) begin
          abort_done++;
        end else if (done_order.size() == 0) begin
          stray_done++;
          fail("planes_done with no tile loading");
        end else begin
          close_tile(1'(done_order.pop_front()), "planes_done");
        end
      end
    end
  end

  // Read one tile's expected coarse words into a bank slot
  task automatic load_expected(string path, int bank, int index);
    int fd;
    int sel;
    int cword;
    int count = 0;
    logic [CFRAME_WORD_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int i = 0; i < TILE_COARSE_WORDS; i++) begin
      seen[bank][i] = 1'b0;
      wanted[bank][i] = 1'b0;
      expect_word[bank][i] = 'x;
    end
    while ($fscanf(
        fd, "%h %h %h", sel, cword, data
    ) == 3) begin
      expect_word[bank][sel*CFRAME_WORDS+cword] = data;
      wanted[bank][sel*CFRAME_WORDS+cword] = 1'b1;
      count++;
    end
    $fclose(fd);
    // A two-level job has no L2 plane
    if (count != ((settings.levels == 2) ? 3 * CFRAME_L2_BASE : TILE_COARSE_WORDS)) begin
      $fatal(1, "%s holds %0d words", path, count);
    end
    tile_index[bank] = index;
    tile_writes[bank] = 0;
    tile_mismatches[bank] = 0;
    tile_duplicates[bank] = 0;
    tile_bad_addr[bank] = 0;
    last_coarse_cycle[bank] = 0;
  endtask

  // Read one tile's loader writes
  task automatic load_stimulus(string path);
    int fd;
    int sel;
    int word;
    logic [FRAME_WORD_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    stim_addr.delete();
    stim_data.delete();
    while ($fscanf(
        fd, "%h %h %h", sel, word, data
    ) == 3) begin
      stim_addr.push_back({2'(sel), FRAME_ADDR_W'(word)});
      stim_data.push_back(data);
    end
    $fclose(fd);
  endtask

  // Open a tile in a bank and read its files
  task automatic open_tile(int index, int bank, bit check);
    string base = $sformatf("%s/%s_t%0d", cases_dir, settings.name, index);
    load_stimulus({base, ".in"});
    if (check) begin
      load_expected({base, ".exp"}, bank, index);
      active[bank] = 1'b1;
      done_order.push_back(bank);
    end
    $display("pyr_tb: tile %0d in bank %0d: %0d loader writes at %0d%%, cycle %0d", index, bank,
             stim_addr.size(), settings.write_pct, cycle);
  endtask

  // Write the tile's words on the loader port, at most one a cycle with random gaps
  task automatic drive_writes(int bank, int limit);
    int index = 0;
    if (limit > stim_addr.size()) limit = stim_addr.size();
    while (index < limit) begin
      if ((frame_wr.req_valid && !frame_wr.req_ready) || $urandom_range(
              99
          ) < settings.write_pct) begin
        frame_wr.req_valid <= 1'b1;
        frame_wr.req_we <= 1'b1;
        frame_wr.req_addr <= {1'(bank), stim_addr[index]};
        frame_wr.req_wdata <= stim_data[index];
      end else begin
        frame_wr.req_valid <= 1'b0;
        frame_wr.req_addr  <= FRAME_AW'($urandom);
        frame_wr.req_wdata <= {3{$urandom}};
      end
      @(posedge clk);
      if (frame_wr.req_valid && frame_wr.req_ready) index++;
    end
    frame_wr.req_valid <= 1'b0;
  endtask

  // Wait until the tile in a bank, or every tile, has been closed
  task automatic wait_closed(int bank);
    longint unsigned start = cycle;
    while ((bank < 0 ? done_order.size() != 0 : active[bank]) && cycle < start + longint'(DONE_TIMEOUT)) begin
      @(posedge clk);
    end
    for (int b = 0; b < 2; b++) begin
      if ((bank < 0 || bank == b) && active[b]) begin
        fail($sformatf("no planes_done for tile %0d within %0d cycles", tile_index[b], DONE_TIMEOUT
             ));
        close_tile(1'(b), "timeout");
        foreach (done_order[i]) begin
          if (done_order[i] == b) begin
            done_order.delete(i);
            break;
          end
        end
      end
    end
  endtask

  // Wait for pyr_idle
  task automatic wait_idle(int limit, string why);
    int count = 0;
    while (job_bus.pyr_idle !== 1'b1 && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (job_bus.pyr_idle !== 1'b1) begin
      fail($sformatf("pyr_idle not high %0d cycles after %s", limit, why));
    end
  endtask

  // Start a job with random values in the fields the unit does not use
  task automatic start_job();
    logic [$bits(params_t)-1:0] par_bits;
    logic [$bits(job_t)-1:0] job_bits;
    params_t par;
    job_t job;
    for (int i = 0; i < $bits(params_t); i++) par_bits[i] = 1'($urandom);
    for (int i = 0; i < $bits(job_t); i++) job_bits[i] = 1'($urandom);
    par = params_t'(par_bits);
    job = job_t'(job_bits);
    par.depth12 = 1'(settings.depth12);
    par.levels = 2'(settings.levels);
    par.sat8 = 8'(settings.sat8);
    par.sat12 = SAMPLE_W'(settings.sat12);
    job.mask_en = 1'(settings.mask_en);
    job_bus.par   <= par;
    job_bus.job   <= job;
    job_bus.start <= 1'b1;
    @(posedge clk);
    job_bus.start <= 1'b0;
  endtask

  // Load tiles of one job
  task automatic run_tiles(int first, int count, int first_bank);
    for (int index = first; index < first + count; index++) begin
      int bank = (first_bank + index - first) % 2;
      // The loader writes a tile only after the previous tile's planes_done, because it offers
      // that tile's bank only then; back-to-back tiles start in the cycle after it
      if (settings.mode == MODE_OVERLAP) begin
        wait_closed(-1);
      end else begin
        wait_closed(-1);
        repeat ($urandom_range(40)) @(posedge clk);
      end
      open_tile(index, bank, settings.levels > 1);
      drive_writes(bank, stim_addr.size());
    end
  endtask

  // Run one case
  task automatic run_case();
    int stop_bank = settings.first_bank;
    errors = 0;
    reports = 0;
    stray_writes = 0;
    stray_done = 0;
    abort_writes = 0;
    abort_done = 0;
    $display("pyr_tb: case %s: %0d-bit, mask %0d, sat8 %h, sat12 %h, levels %0d, mode %0d",
             settings.name, settings.depth12 != 0 ? 12 : 8, settings.mask_en, settings.sat8,
             settings.sat12, settings.levels, settings.mode);
    case (settings.mode)
      MODE_NORMAL, MODE_OVERLAP: begin
        start_job();
        repeat ($urandom_range(20, 4)) @(posedge clk);
        if (settings.levels == 1) expect_idle = 1'b1;
        run_tiles(0, settings.tiles, settings.first_bank);
        wait_closed(-1);
        if (settings.levels == 1) repeat (LEVELS1_WAIT) @(posedge clk);
        expect_idle = 1'b0;
        wait_idle(IDLE_TIMEOUT, "the last planes_done");
      end

      MODE_ABORT: begin
        start_job();
        repeat ($urandom_range(20, 4)) @(posedge clk);
        open_tile(0, stop_bank, 1'b1);
        drive_writes(stop_bank, settings.stop_at);
        $display("pyr_tb: abort after %0d loader writes at cycle %0d, %0d coarse writes so far",
                 settings.stop_at, cycle, tile_writes[stop_bank]);
        job_bus.abort <= 1'b1;

        // Drop the tile after the monitor has taken this edge's write
        @(negedge clk);
        aborting = 1'b1;
        active[stop_bank] = 1'b0;
        done_order.delete();
        @(posedge clk);
        wait_idle(ABORT_IDLE_TIMEOUT, "the abort");
        repeat (16) @(posedge clk);
        $display("pyr_tb: idle at cycle %0d, %0d coarse writes and %0d planes_done during abort",
                 cycle, abort_writes, abort_done);
        job_bus.abort <= 1'b0;
        @(posedge clk);
        aborting = 1'b0;
        repeat ($urandom_range(10, 2)) @(posedge clk);
        start_job();
        repeat ($urandom_range(20, 4)) @(posedge clk);
        run_tiles(1, 1, settings.same_bank_after_stop != 0 ? stop_bank : 1 - stop_bank);
        wait_closed(-1);
        wait_idle(IDLE_TIMEOUT, "the last planes_done");
      end

      MODE_RESET: begin
        start_job();
        repeat ($urandom_range(20, 4)) @(posedge clk);
        open_tile(0, stop_bank, 1'b1);
        drive_writes(stop_bank, settings.stop_at);
        $display("pyr_tb: reset after %0d loader writes at cycle %0d, %0d coarse writes so far",
                 settings.stop_at, cycle, tile_writes[stop_bank]);
        in_reset_check = 1'b1;
        rst_n <= 1'b0;
        @(negedge clk);
        active[stop_bank] = 1'b0;
        done_order.delete();
        repeat (RESET_CYCLES) @(posedge clk);

        // Start the next job in the first cycle after reset
        rst_n <= 1'b1;
        settings.mode = MODE_NORMAL;
        start_job();
        in_reset_check = 1'b0;
        open_tile(1, settings.same_bank_after_stop != 0 ? stop_bank : 1 - stop_bank, 1'b1);
        drive_writes(settings.same_bank_after_stop != 0 ? stop_bank : 1 - stop_bank,
                     stim_addr.size());
        wait_closed(-1);
        wait_idle(IDLE_TIMEOUT, "the last planes_done");
        settings.mode = MODE_RESET;
      end

      default: $fatal(1, "unknown mode %0d", settings.mode);
    endcase

    // Look for late activity
    repeat (200) @(posedge clk);
    if (errors == 0) begin
      passed++;
      $display("pyr_tb: case %s: PASS at cycle %0d", settings.name, cycle);
    end else begin
      failed++;
      $display("pyr_tb: case %s: FAIL with %0d errors (%0d stray writes, %0d stray planes_done)",
               settings.name, errors, stray_writes, stray_done);
    end
  endtask

  initial begin
    int fd;
    int mode;
    string only;
    if (!$value$plusargs("cases=%s", cases_dir)) $fatal(1, "+cases=<folder> is required");
    if (!$value$plusargs("only=%s", only)) only = "";
    if ($test$plusargs("no_stall_bursts")) stall_bursts = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    last_loader_write = 0;
    in_reset_check = 1'b1;
    aborting = 1'b0;
    expect_idle = 1'b0;
    active[0] = 1'b0;
    active[1] = 1'b0;
    settings.frame_ready_pct = 100;
    settings.coarse_ready_pct = 100;
    job_bus.start = 1'b0;
    job_bus.abort = 1'b0;
    job_bus.job = '0;
    job_bus.par = '0;
    frame_wr.req_valid = 1'b0;
    frame_wr.req_we = 1'b1;
    frame_wr.req_addr = '0;
    frame_wr.req_wdata = '0;
    repeat (RESET_CYCLES + 1) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset_check = 1'b0;
    repeat (8) @(posedge clk);
    if (job_bus.pyr_idle !== 1'b1) begin
      $display("pyr_tb: pyr_idle is %b after reset", job_bus.pyr_idle);
      failed++;
    end

    fd = $fopen({cases_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the case list");
    while ($fscanf(
        fd,
        "%s %d %d %h %h %d %d %d %d %d %d %d %d %d",
        settings.name,
        settings.depth12,
        settings.mask_en,
        settings.sat8,
        settings.sat12,
        settings.levels,
        settings.write_pct,
        settings.frame_ready_pct,
        settings.coarse_ready_pct,
        mode,
        settings.stop_at,
        settings.first_bank,
        settings.same_bank_after_stop,
        settings.tiles
    ) == 14) begin
      settings.mode = mode_e'(mode);
      void'($value$plusargs("coarse_ready=%d", settings.coarse_ready_pct));
      void'($value$plusargs("write_rate=%d", settings.write_pct));
      if (only == "" || only == settings.name) run_case();
    end
    $fclose(fd);
    if (passed + failed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
