// Read DMA unit testbench

module dof_rdma_tb;
  import dof_pkg::*;
  import dof_rdma_tb_pkg::*;

  localparam int unsigned MAX_REPORTS = 10;
  localparam longint unsigned ADDRESS_SPAN = 64'h00_4000_0000;

  logic                             clk;
  logic                             rst_n;

  // AXI read channels
  logic                             arvalid;
  logic                             arready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [ AXI_LEN_W-1:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic            [           3:0] arcache;
  logic            [           2:0] arprot;
  logic                             rvalid;
  logic                             rready;
  logic            [  AXI_ID_W-1:0] rid;
  logic            [AXI_DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;

  // Memory model settings and results
  int unsigned                      latency_min;
  int unsigned                      latency_max;
  int unsigned                      arready_percent;
  int unsigned                      rvalid_percent;
  int unsigned                      mem_errors;
  int unsigned                      mem_outstanding;
  int unsigned                      mem_max_outstanding;
  int unsigned                      mem_bursts;
  int unsigned                      mem_beats;

  // Stream drivers
  int unsigned                      cmd_valid_percent;
  int unsigned                      beat_ready_percent;
  rd_cmd_t                          cmd_queue           [$];
  rd_beat_t                         expected            [$];
  bit                               checking;
  int unsigned                      errors;
  int unsigned                      reports;
  int unsigned                      beats_seen;
  int unsigned                      beats_dropped;
  int unsigned                      err_beats;
  longint unsigned                  cycle;
  longint unsigned                  first_beat_cycle;
  longint unsigned                  last_beat_cycle;
  int unsigned                      passed;
  int unsigned                      failed;
  int unsigned                      seed;
  longint unsigned                  watchdog;

  dof_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_cmd_t)
  ) cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(rd_beat_t)
  ) beat (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dof_rdma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job_bus.rdma),
      .cmd          (cmd.dst),
      .beat         (beat.src),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast)
  );

  dof_rdma_axi_mem u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .arvalid        (arvalid),
      .arready        (arready),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .arsize         (arsize),
      .arburst        (arburst),
      .arcache        (arcache),
      .arprot         (arprot),
      .rvalid         (rvalid),
      .rready         (rready),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .latency_min    (latency_min),
      .latency_max    (latency_max),
      .arready_percent(arready_percent),
      .rvalid_percent (rvalid_percent),
      .errors         (mem_errors),
      .outstanding    (mem_outstanding),
      .max_outstanding(mem_max_outstanding),
      .bursts         (mem_bursts),
      .beats          (mem_beats)
  );

  // Unused job fields
  assign job_bus.start = 1'b0;
  assign job_bus.job   = '0;
  assign job_bus.par   = '0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void report(string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      $display("[%0t] ERROR %s", $time, message);
      reports++;
    end
  endfunction

  // Build the expected beats of a command
  function automatic void expect_command(rd_cmd_t command);
    longint unsigned row_address;
    int unsigned out_beats;
    int unsigned row_bytes;
    row_bytes = int'(command.row_bytes);
    out_beats = (row_bytes + 15) / 16;
    for (int unsigned row = 0; row < int'(command.rows); row++) begin
      row_address = longint'(command.base) + longint'(row) * longint'(command.stride);
      for (int unsigned k = 0; k < out_beats; k++) begin
        rd_beat_t want;
        int unsigned count;
        count = (row_bytes - 16 * k < 16) ? row_bytes - 16 * k : 16;
        want = '0;
        want.stream = command.stream;
        want.tx = command.tx;
        want.ty = command.ty;
        want.nbytes = 5'(count);
        want.row_last = k == out_beats - 1;
        want.cmd_last = want.row_last && row == int'(command.rows) - 1;
        for (int unsigned j = 0; j < count; j++) begin
          longint unsigned address;
          address = row_address + 16 * longint'(k) + longint'(j);
          if (is_bad(address)) begin
            want.err = 1'b1;
          end else begin
            want.data[8*j+:8] = mem_byte(address);
          end
        end
        expected.push_back(want);
      end
    end
  endfunction

  // Compare one output beat
  function automatic void check_beat(rd_beat_t seen);
    rd_beat_t want;
    if (expected.size() == 0) begin
      report($sformatf("unexpected beat nbytes %0d", seen.nbytes));
      return;
    end
    want = expected.pop_front();
    if (seen.stream != want.stream || seen.tx != want.tx || seen.ty != want.ty ||
        seen.nbytes != want.nbytes || seen.err != want.err || seen.row_last != want.row_last ||
        seen.cmd_last != want.cmd_last) begin
      report($sformatf(
             "beat %0d flags: seen stream %0d tile %0d,%0d nbytes %0d err %0d row_last %0d cmd_last %0d, expected stream %0d tile %0d,%0d nbytes %0d err %0d row_last %0d cmd_last %0d",
             beats_seen,
             seen.stream,
             seen.tx,
             seen.ty,
             seen.nbytes,
             seen.err,
             seen.row_last,
             seen.cmd_last,
             want.stream,
             want.tx,
             want.ty,
             want.nbytes,
             want.err,
             want.row_last,
             want.cmd_last
             ));
    end
    for (int unsigned j = 0; j < int'(want.nbytes) && j < 16; j++) begin
      if (seen.data[8*j+:8] != want.data[8*j+:8]) begin
        report($sformatf(
               "beat %0d byte %0d: seen %02h, expected %02h",
               beats_seen,
               j,
               seen.data[8*j+:8],
               want.data[8*j+:8]
               ));
        break;
      end
    end
  endfunction

  // Drive commands and take beats
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      cmd.valid  <= 1'b0;
      beat.ready <= 1'b0;
    end else begin
      if (cmd.valid && cmd.ready) begin
        if (checking && !job_bus.abort) begin
          expect_command(cmd_queue[0]);
        end
        void'(cmd_queue.pop_front());
      end
      if (!cmd.valid || cmd.ready) begin
        if (cmd_queue.size() != 0 && chance(cmd_valid_percent)) begin
          cmd.valid <= 1'b1;
          cmd.data  <= cmd_queue[0];
        end else begin
          cmd.valid <= 1'b0;
        end
      end

      if (beat.valid && beat.ready) begin
        if (checking && !job_bus.abort) begin
          check_beat(beat.data);
          beats_seen++;
          if (beat.data.err) begin
            err_beats++;
          end
          if (first_beat_cycle == 0) begin
            first_beat_cycle = cycle;
          end
          last_beat_cycle = cycle;
        end else begin
          beats_dropped++;
        end
      end
      beat.ready <= chance(beat_ready_percent);
    end
  end

  // Pick a random command
  function automatic rd_cmd_t random_command(int unsigned max_bytes, int unsigned max_rows);
    rd_cmd_t command;
    int unsigned pick;
    command = '0;
    command.stream = stream_e'($urandom % 5);
    command.tx = 5'($urandom);
    command.ty = 5'($urandom);
    pick = $urandom % 10;
    if (pick < 4) begin
      command.row_bytes = 16'(1 + $urandom % 64);
    end else if (pick < 8) begin
      command.row_bytes = 16'(1 + $urandom % max_bytes);
    end else begin
      command.row_bytes = 16'(max_bytes - $urandom % 3);
    end
    command.rows = 9'(1 + $urandom % max_rows);
    pick = $urandom % 6;
    case (pick)
      0: command.stride = '0;
      1: command.stride = 26'(command.row_bytes);
      2: command.stride = 26'(4096 - 8 + $urandom % 17);
      3: command.stride = 26'(command.row_bytes + $urandom % 300);
      default: command.stride = 26'($urandom % 20000);
    endcase
    pick = $urandom % 4;
    if (pick == 0) begin
      command.base = 40'(({$urandom, $urandom} % ADDRESS_SPAN) | 64'hFF0) - 40'($urandom % 32);
    end else begin
      command.base = 40'({$urandom, $urandom} % ADDRESS_SPAN);
    end
    return command;
  endfunction

  // Wait for the unit and the memory to drain
  task automatic drain(longint unsigned limit, string name);
    longint unsigned start;
    start = cycle;
    while (!(cmd_queue.size() == 0 && !cmd.valid && expected.size() == 0 && job_bus.rdma_idle &&
             mem_outstanding == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        report($sformatf(
               "%s: not drained after %0d cycles (%0d commands, %0d beats expected)",
               name,
               limit,
               cmd_queue.size(),
               expected.size()
               ));
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (!job_bus.rdma_idle) begin
      report($sformatf("%s: rdma_idle low after drain", name));
    end
  endtask

  task automatic set_axi(int unsigned lat_min, int unsigned lat_max, int unsigned ar_pct,
                         int unsigned r_pct);
    latency_min = lat_min;
    latency_max = lat_max;
    arready_percent = ar_pct;
    rvalid_percent = r_pct;
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // Score one test
  task automatic finish_test(string name, int unsigned errors_before);
    int unsigned found;
    found = errors + mem_errors - errors_before;
    if (found == 0) begin
      passed++;
      $display("[%0t] PASS %s", $time, name);
    end else begin
      failed++;
      $display("[%0t] FAIL %s (%0d errors)", $time, name, found);
    end
  endtask

  task automatic random_traffic(string name, int unsigned count, int unsigned max_bytes,
                                int unsigned max_rows);
    int unsigned errors_start;
    int unsigned beats_start;
    int unsigned err_start;
    int unsigned bursts_start;
    errors_start = errors + mem_errors;
    beats_start = beats_seen;
    err_start = err_beats;
    bursts_start = mem_bursts;
    $display("[%0t] test %s: %0d commands", $time, name, count);
    checking = 1'b1;
    for (int unsigned i = 0; i < count; i++) begin
      cmd_queue.push_back(random_command(max_bytes, max_rows));
    end
    drain(longint'(count) * 40000, name);
    $display("[%0t] test %s: %0d beats checked (%0d with err), %0d bursts, max %0d outstanding",
             $time, name, beats_seen - beats_start, err_beats - err_start,
             mem_bursts - bursts_start, mem_max_outstanding);
    finish_test(name, errors_start);
  endtask

  // Measure a full-rate stream
  task automatic throughput(string name, rd_cmd_t command, int unsigned min_permille);
    int unsigned errors_start;
    int unsigned beats_before;
    int unsigned mem_beats_before;
    longint unsigned start;
    longint unsigned span;
    int unsigned permille;
    errors_start = errors + mem_errors;
    beats_before = beats_seen;
    mem_beats_before = mem_beats;
    first_beat_cycle = 0;
    checking = 1'b1;
    start = cycle;
    cmd_queue.push_back(command);
    drain(2000000, name);
    span = last_beat_cycle - first_beat_cycle + 1;
    permille = int'(longint'(mem_beats - mem_beats_before) * 1000 / span);
    $display(
        "[%0t] test %s: %0d AXI beats, %0d output beats in %0d cycles (%0d.%03d AXI beats per cycle), first beat after %0d cycles, max %0d outstanding",
        $time, name, mem_beats - mem_beats_before, beats_seen - beats_before, span,
        permille / 1000, permille % 1000, first_beat_cycle - start, mem_max_outstanding);
    if (permille < min_permille) begin
      report($sformatf(
             "%s: %0d.%03d AXI beats per cycle, below %0d.%03d",
             name,
             permille / 1000,
             permille % 1000,
             min_permille / 1000,
             min_permille % 1000
             ));
    end
    finish_test(name, errors_start);
  endtask

  // Abort with bursts in flight
  task automatic abort_once(string name, int unsigned round);
    longint unsigned start;
    int unsigned dropped_start;
    int unsigned wait_outstanding;
    checking = 1'b1;
    for (int unsigned i = 0; i < 12; i++) begin
      cmd_queue.push_back(random_command(8192, 8));
    end
    wait_outstanding = 1 + $urandom % 16;
    start = cycle;
    while (mem_outstanding < wait_outstanding && cycle - start < 100000) begin
      @(posedge clk);
    end
    repeat ($urandom % 8) @(posedge clk);
    if (mem_outstanding == 0) begin
      report($sformatf("%s: no burst outstanding before abort", name));
    end
    $display(
        "[%0t] test %s: abort %0d with %0d bursts outstanding, ARVALID %0d, %0d commands queued",
        $time, name, round, mem_outstanding, arvalid, cmd_queue.size());
    arready_percent = 20;
    dropped_start   = beats_dropped;
    job_bus.abort <= 1'b1;
    @(posedge clk);
    start = cycle;
    while (!(job_bus.rdma_idle && mem_outstanding == 0 && cmd_queue.size() == 0) &&
           cycle - start < 100000) begin
      @(posedge clk);
      if (chance(2)) begin
        cmd_queue.push_back(random_command(512, 4));
      end
    end
    if (!job_bus.rdma_idle || mem_outstanding != 0) begin
      report($sformatf("%s: not idle after abort (%0d bursts outstanding)", name, mem_outstanding));
    end
    $display("[%0t] test %s: idle %0d cycles after abort, %0d beats offered under abort", $time,
             name, cycle - start, beats_dropped - dropped_start);
    if (beats_dropped - dropped_start > 2) begin
      report($sformatf("%s: %0d beats offered under abort", name, beats_dropped - dropped_start));
    end
    job_bus.abort <= 1'b0;
    expected.delete();
    @(posedge clk);
    arready_percent = 80;
  endtask

  task automatic abort_test(string name, int unsigned rounds);
    int unsigned errors_start;
    errors_start = errors + mem_errors;
    $display("[%0t] test %s", $time, name);
    for (int unsigned round = 0; round < rounds; round++) begin
      abort_once(name, round);
    end
    finish_test(name, errors_start);
  endtask

  // Reset with traffic in flight
  task automatic reset_test(string name);
    int unsigned errors_start;
    longint unsigned start;
    errors_start = errors + mem_errors;
    $display("[%0t] test %s", $time, name);
    checking = 1'b1;
    for (int unsigned i = 0; i < 10; i++) begin
      cmd_queue.push_back(random_command(4096, 6));
    end
    start = cycle;
    while (mem_outstanding < 6 && cycle - start < 100000) begin
      @(posedge clk);
    end
    repeat ($urandom % 50) @(posedge clk);
    $display("[%0t] test %s: reset with %0d bursts outstanding", $time, name, mem_outstanding);
    rst_n = 1'b0;
    cmd_queue.delete();
    expected.delete();
    repeat (3) begin
      @(posedge clk);
      #0.5;
      if (arvalid || rready || beat.valid || cmd.ready) begin
        report($sformatf("%s: valid or ready high in reset", name));
      end
      if (!job_bus.rdma_idle) begin
        report($sformatf("%s: rdma_idle low in reset", name));
      end
    end
    // Present a command in the first cycle after reset
    cmd_valid_percent = 100;
    cmd_queue.push_back(random_command(2048, 4));
    rst_n = 1'b1;
    @(posedge clk);
    #0.5;
    if (!cmd.valid) begin
      report($sformatf("%s: command not presented after reset", name));
    end
    drain(200000, name);
    finish_test(name, errors_start);
  endtask

  task automatic mark_bad(longint unsigned address, int unsigned beats);
    for (int unsigned i = 0; i < beats; i++) begin
      bad_beats[(address>>4)+i] = 1'b1;
    end
  endtask

  // Run the tests
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 20000000;
    end
    void'($urandom(seed));
    $display("dof_rdma_tb: seed %0d", seed);
    passed = 0;
    failed = 0;
    errors = 0;
    reports = 0;
    checking = 1'b0;
    job_bus.abort = 1'b0;
    cmd_valid_percent = 100;
    beat_ready_percent = 100;
    set_axi(1, 10, 100, 100);
    apply_reset(5);

    // Aligned rows, short latency
    begin
      int unsigned errors_start = errors + mem_errors;
      $display("[%0t] test aligned", $time);
      checking = 1'b1;
      for (int unsigned i = 0; i < 8; i++) begin
        rd_cmd_t command;
        command = random_command(1024, 4);
        command.base[3:0] = 4'h0;
        command.row_bytes = 16'(16 * (1 + $urandom % 64));
        command.stride = 26'(16 * ($urandom % 200));
        cmd_queue.push_back(command);
      end
      drain(100000, "aligned");
      finish_test("aligned", errors_start);
    end

    // Random commands, random latency and duty
    set_axi(0, 200, 70, 80);
    cmd_valid_percent  = 60;
    beat_ready_percent = 70;
    random_traffic("random", 60, 8192, 4);

    // Short rows and border replication
    set_axi(0, 100, 90, 90);
    beat_ready_percent = 90;
    random_traffic("short_rows", 120, 48, 24);

    // Heavy output backpressure
    set_axi(0, 200, 100, 100);
    beat_ready_percent = 15;
    random_traffic("backpressure", 30, 2048, 6);

    // Read errors
    bad_beats.delete();
    for (int unsigned i = 0; i < 400; i++) begin
      mark_bad({$urandom, $urandom} % ADDRESS_SPAN, 1 + $urandom % 20);
    end
    begin
      int unsigned errors_start = errors + mem_errors;
      int unsigned err_start = err_beats;
      $display("[%0t] test read_errors", $time);
      set_axi(0, 150, 80, 80);
      beat_ready_percent = 80;
      checking = 1'b1;
      for (int unsigned i = 0; i < 60; i++) begin
        rd_cmd_t command;
        longint unsigned bad_address;
        command = random_command(4096, 4);
        // Place a failing region inside the first row
        bad_address = longint'(command.base) + longint'($urandom % int'(command.row_bytes));
        mark_bad(bad_address, 1 + $urandom % 18);
        cmd_queue.push_back(command);
      end
      drain(60 * 40000, "read_errors");
      $display("[%0t] test read_errors: %0d beats with err", $time, err_beats - err_start);
      if (err_beats == err_start) begin
        report("read_errors: no beat with err");
      end
      finish_test("read_errors", errors_start);
    end
    bad_beats.delete();

    // Full-rate streams under 200 cycles of latency
    set_axi(200, 200, 100, 100);
    cmd_valid_percent  = 100;
    beat_ready_percent = 100;
    throughput("throughput_aligned",
               '{
                   stream: STREAM_CUR,
                   tx: 5'd3,
                   ty: 5'd4,
                   base: 40'h12_3450_0000,
                   row_bytes: 16'd4096,
                   rows: 9'd24,
                   stride: 26'd8192
               },
               950);
    set_axi(0, 200, 100, 100);
    throughput("throughput_random_latency",
               '{
                   stream: STREAM_PREV,
                   tx: 5'd1,
                   ty: 5'd2,
                   base: 40'h00_2000_0000,
                   row_bytes: 16'd8192,
                   rows: 9'd12,
                   stride: 26'd8192
               },
               950);
    set_axi(200, 200, 100, 100);
    throughput("throughput_tile_rows",
               '{
                   stream: STREAM_NEXT,
                   tx: 5'd7,
                   ty: 5'd1,
                   base: 40'h00_3000_0730,
                   row_bytes: 16'd256,
                   rows: 9'd192,
                   stride: 26'd1920
               },
               950);
    // Rows of 17 beats take two bursts each, so 16 bursts hold about 136 beats against 200
    // cycles of latency.
    throughput("throughput_unaligned_rows",
               '{
                   stream: STREAM_NEXT,
                   tx: 5'd7,
                   ty: 5'd1,
                   base: 40'h00_3000_0731,
                   row_bytes: 16'd256,
                   rows: 9'd192,
                   stride: 26'd1921
               },
               600);

    // Abort with bursts in flight, then a new job
    set_axi(20, 200, 80, 90);
    beat_ready_percent = 60;
    cmd_valid_percent  = 80;
    abort_test("abort", 8);
    random_traffic("after_abort", 20, 4096, 4);

    // Reset in mid-traffic, then a new job
    set_axi(20, 200, 80, 90);
    reset_test("reset");
    random_traffic("after_reset", 20, 4096, 4);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("[%0t] ERROR watchdog expired after %0d cycles", $time, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
