// Read DMA unit testbench

module dof_rdma_tb;
  import dof_pkg::*;
  import dof_rdma_tb_pkg::*;

  localparam int unsigned MAX_REPORTS = 10;
  localparam longint unsigned ADDRESS_SPAN = 64'h00_4000_0000;
  // Check commands read above this address and loader commands below it, so the address
  // monitor can tell their bursts apart.
  localparam longint unsigned CHECK_REGION = 64'h80_0000_0000;
  localparam int unsigned PRIORITY_ROWS = 2;

  typedef struct {
    bit          check;
    int unsigned beats;
  } port_burst_t;

  typedef struct {
    int unsigned     beats;
    bit              first;
    longint unsigned loader_starts;
  } row_track_t;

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

  // Check stream drivers
  int unsigned                      check_valid_percent;
  rd_cmd_t                          check_queue         [$];
  rd_beat_t                         check_expected      [$];
  int unsigned                      check_beats_seen;
  int unsigned                      check_err_beats;
  int unsigned                      check_beats_dropped;

  // Address monitor
  port_burst_t                      port_bursts         [$];
  int unsigned                      port_beat;
  int unsigned                      check_outstanding;
  int unsigned                      check_bursts;
  row_track_t                       loader_rows         [$];
  row_track_t                       check_rows          [$];
  int unsigned                      loader_row_left;
  int unsigned                      check_row_left;
  longint unsigned                  loader_row_starts;
  int unsigned                      priority_checked;
  int unsigned                      priority_worst;
  bit                               track_rows;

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

  dof_rdma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job_bus.rdma),
      .cmd          (cmd.dst),
      .beat         (beat.src),
      .check_cmd    (check_cmd.dst),
      .check_beat   (check_beat.src),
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
        if (command.stream == STREAM_CHECK) begin
          check_expected.push_back(want);
        end else begin
          expected.push_back(want);
        end
      end
    end
  endfunction

  // Queue the row lengths of a command for the address monitor
  function automatic void track_command(rd_cmd_t command);
    longint unsigned row_address;
    row_track_t row;
    for (int unsigned r = 0; r < int'(command.rows); r++) begin
      row_address = longint'(command.base) + longint'(r) * longint'(command.stride);
      row.beats = int'(((row_address & 15) + longint'(command.row_bytes) - 1) / 16) + 1;
      row.first = r == 0;
      row.loader_starts = loader_row_starts;
      if (command.stream == STREAM_CHECK) begin
        check_rows.push_back(row);
      end else begin
        loader_rows.push_back(row);
      end
    end
  endfunction

  // Compare one output beat
  function automatic void compare_beat(rd_beat_t seen, bit check);
    rd_beat_t want;
    if (check ? check_expected.size() == 0 : expected.size() == 0) begin
      report($sformatf("unexpected %s beat nbytes %0d", check ? "check" : "loader", seen.nbytes));
      return;
    end
    want = check ? check_expected.pop_front() : expected.pop_front();
    if (seen.stream != want.stream || seen.tx != want.tx || seen.ty != want.ty ||
        seen.nbytes != want.nbytes || seen.err != want.err || seen.row_last != want.row_last ||
        seen.cmd_last != want.cmd_last) begin
      report($sformatf(
             "%s beat %0d flags: seen stream %0d tile %0d,%0d nbytes %0d err %0d row_last %0d cmd_last %0d, expected stream %0d tile %0d,%0d nbytes %0d err %0d row_last %0d cmd_last %0d",
             check ? "check" : "loader",
             check ? check_beats_seen : beats_seen,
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
               "%s beat %0d byte %0d: seen %02h, expected %02h",
               check ? "check" : "loader",
               check ? check_beats_seen : beats_seen,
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
          track_command(cmd_queue[0]);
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
          compare_beat(beat.data, 1'b0);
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

  // Drive check commands and take check beats
  // The check stream's sink keeps ready high, as the ring does.
  always @(posedge clk) begin
    if (!rst_n) begin
      check_cmd.valid  <= 1'b0;
      check_beat.ready <= 1'b0;
    end else begin
      if (check_cmd.valid && check_cmd.ready) begin
        if (checking && !job_bus.abort) begin
          expect_command(check_queue[0]);
          track_command(check_queue[0]);
        end
        void'(check_queue.pop_front());
      end
      if (!check_cmd.valid || check_cmd.ready) begin
        if (check_queue.size() != 0 && chance(check_valid_percent)) begin
          check_cmd.valid <= 1'b1;
          check_cmd.data  <= check_queue[0];
        end else begin
          check_cmd.valid <= 1'b0;
        end
      end

      if (check_beat.valid && check_beat.ready) begin
        if (checking && !job_bus.abort) begin
          compare_beat(check_beat.data, 1'b1);
          check_beats_seen++;
          if (check_beat.data.err) begin
            check_err_beats++;
          end
          if (first_beat_cycle == 0) begin
            first_beat_cycle = cycle;
          end
          last_beat_cycle = cycle;
        end else begin
          check_beats_dropped++;
        end
      end
      check_beat.ready <= 1'b1;
    end
  end

  // Follow bursts at the port
  // Each burst is a check or loader burst by its address. A row starts with the burst that
  // follows the last beat of the stream's previous row. A check command's first row may find
  // a loader row being split and a one-burst loader row still waiting at the address channel,
  // so at most PRIORITY_ROWS loader rows may start between its acceptance and its first burst.
  always @(posedge clk) begin
    if (!rst_n) begin
      port_bursts.delete();
      port_beat = 0;
      check_outstanding = 0;
    end else begin
      if (rvalid && rready && port_bursts.size() != 0) begin
        if (port_beat == port_bursts[0].beats - 1) begin
          if (port_bursts[0].check) begin
            check_outstanding--;
          end
          void'(port_bursts.pop_front());
          port_beat = 0;
        end else begin
          port_beat++;
        end
      end
      if (arvalid && arready) begin
        automatic bit is_check = (longint'(araddr) & CHECK_REGION) != 0;
        port_bursts.push_back('{check: is_check, beats: int'(arlen) + 1});
        if (is_check) begin
          check_outstanding++;
          check_bursts++;
        end
        if (track_rows && !job_bus.abort) begin
          track_burst(is_check, int'(arlen) + 1);
        end
      end
    end
  end

  function automatic void track_burst(bit is_check, int unsigned beats);
    row_track_t row;
    if (!is_check) begin
      if (loader_row_left == 0) begin
        if (loader_rows.size() == 0) begin
          report("loader burst with no loader row expected");
          return;
        end
        row = loader_rows.pop_front();
        loader_row_left = row.beats;
        loader_row_starts++;
      end
      if (beats > loader_row_left) begin
        report($sformatf(
               "loader burst of %0d beats with %0d left in its row", beats, loader_row_left));
        loader_row_left = beats;
      end
      loader_row_left -= beats;
      return;
    end
    if (check_row_left == 0) begin
      if (check_rows.size() == 0) begin
        report("check burst with no check row expected");
        return;
      end
      row = check_rows.pop_front();
      check_row_left = row.beats;
      if (row.first) begin
        priority_checked++;
        if (loader_row_starts - row.loader_starts > priority_worst) begin
          priority_worst = int'(loader_row_starts - row.loader_starts);
        end
        if (loader_row_starts - row.loader_starts > PRIORITY_ROWS) begin
          report($sformatf(
                 "%0d loader rows started before a ready check row",
                 loader_row_starts - row.loader_starts
                 ));
        end
      end
    end
    if (beats > check_row_left) begin
      report($sformatf("check burst of %0d beats with %0d left in its row", beats, check_row_left));
      check_row_left = beats;
    end
    check_row_left -= beats;
  endfunction

  // Restart the row monitor after an abort or a reset
  function automatic void clear_rows();
    loader_rows.delete();
    check_rows.delete();
    loader_row_left = 0;
    check_row_left  = 0;
  endfunction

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

  // Pick a random check command
  // The ring reads whole aligned beats, one row a command, and a few commands of more rows
  // cover row_last on the check stream.
  function automatic rd_cmd_t random_check_command(int unsigned max_beats);
    rd_cmd_t command;
    command = '0;
    command.stream = STREAM_CHECK;
    command.tx = 5'($urandom);
    command.ty = 5'($urandom);
    command.row_bytes = 16'(16 * (1 + $urandom % max_beats));
    command.rows = 9'(1);
    command.stride = 26'(16 * ($urandom % 1200));
    if ($urandom % 10 == 0) begin
      command.rows = 9'(2 + $urandom % 3);
    end
    command.base = 40'(CHECK_REGION | ({$urandom, $urandom} % ADDRESS_SPAN)) & ~40'hF;
    if ($urandom % 4 == 0) begin
      command.base = command.base | 40'hFF0;
    end
    return command;
  endfunction

  // Wait for the unit and the memory to drain
  task automatic drain(longint unsigned limit, string name);
    longint unsigned start;
    start = cycle;
    while (!(cmd_queue.size() == 0 && !cmd.valid && expected.size() == 0 &&
             check_queue.size() == 0 && !check_cmd.valid && check_expected.size() == 0 &&
             job_bus.rdma_idle && mem_outstanding == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        report($sformatf(
               "%s: not drained after %0d cycles (%0d + %0d commands, %0d + %0d beats expected)",
               name,
               limit,
               cmd_queue.size(),
               check_queue.size(),
               expected.size(),
               check_expected.size()
               ));
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (!job_bus.rdma_idle) begin
      report($sformatf("%s: rdma_idle low after drain", name));
    end
    if (loader_rows.size() != 0 || check_rows.size() != 0 || loader_row_left != 0 ||
        check_row_left != 0) begin
      report($sformatf(
             "%s: %0d loader and %0d check rows never issued",
             name,
             loader_rows.size(),
             check_rows.size()
             ));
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
                                int unsigned max_rows, int unsigned check_count = 0,
                                int unsigned check_max_beats = 128);
    int unsigned errors_start;
    int unsigned beats_start;
    int unsigned err_start;
    int unsigned bursts_start;
    int unsigned check_start;
    int unsigned check_err_start;
    int unsigned check_bursts_start;
    int unsigned priority_start;
    errors_start = errors + mem_errors;
    beats_start = beats_seen;
    err_start = err_beats;
    bursts_start = mem_bursts;
    check_start = check_beats_seen;
    check_err_start = check_err_beats;
    check_bursts_start = check_bursts;
    priority_start = priority_checked;
    priority_worst = 0;
    $display("[%0t] test %s: %0d loader and %0d check commands", $time, name, count, check_count);
    checking = 1'b1;
    for (int unsigned i = 0; i < count; i++) begin
      cmd_queue.push_back(random_command(max_bytes, max_rows));
    end
    for (int unsigned i = 0; i < check_count; i++) begin
      check_queue.push_back(random_check_command(check_max_beats));
    end
    drain(longint'(count + check_count) * 40000, name);
    $display(
        "[%0t] test %s: %0d loader beats checked (%0d with err), %0d bursts, max %0d outstanding",
        $time, name, beats_seen - beats_start, err_beats - err_start, mem_bursts - bursts_start,
        mem_max_outstanding);
    if (check_count != 0) begin
      $display(
          "[%0t] test %s: %0d check beats checked (%0d with err), %0d check bursts, priority checked on %0d commands, at most %0d loader rows started ahead",
          $time, name, check_beats_seen - check_start, check_err_beats - check_err_start,
          check_bursts - check_bursts_start, priority_checked - priority_start, priority_worst);
      if (check_beats_seen == check_start) begin
        report($sformatf("%s: no check beat seen", name));
      end
    end
    finish_test(name, errors_start);
  endtask

  // Check the issue priority against a long loader command
  // The loader command's rows take 16 bursts each. Check commands arrive once it runs, and each
  // must wait for at most the loader row being split.
  task automatic priority_test(string name);
    int unsigned errors_start;
    longint unsigned start;
    longint unsigned starts_before;
    longint unsigned starts_at_check;
    rd_cmd_t command;
    errors_start = errors + mem_errors;
    $display("[%0t] test %s", $time, name);
    checking = 1'b1;
    priority_worst = 0;
    command = '{
        stream: STREAM_PREV,
        tx: 5'd2,
        ty: 5'd5,
        base: 40'h00_1000_0000,
        row_bytes: 16'd4096,
        rows: 9'd32,
        stride: 26'd8192
    };
    starts_before = loader_row_starts;
    cmd_queue.push_back(command);
    start = cycle;
    while (loader_row_starts - starts_before < 3 && cycle - start < 100000) begin
      @(posedge clk);
    end
    starts_at_check = loader_row_starts - starts_before;
    for (int unsigned i = 0; i < 8; i++) begin
      command = random_check_command(128);
      command.rows = 9'(1);
      command.row_bytes = 16'd2048;
      check_queue.push_back(command);
    end
    drain(400000, name);
    $display(
        "[%0t] test %s: check commands queued after %0d of 32 loader rows, at most %0d loader rows started ahead of a ready check row",
        $time, name, starts_at_check, priority_worst);
    if (starts_at_check >= 8) begin
      report($sformatf("%s: check commands queued only after %0d loader rows", name, starts_at_check
             ));
    end
    finish_test(name, errors_start);
  endtask

  // Measure a full-rate stream
  // Check commands given with the loader command share the read channel with it.
  task automatic throughput(string name, rd_cmd_t command, int unsigned min_permille,
                            int unsigned check_count = 0);
    int unsigned errors_start;
    int unsigned beats_before;
    int unsigned check_beats_before;
    int unsigned mem_beats_before;
    longint unsigned start;
    longint unsigned span;
    int unsigned permille;
    errors_start = errors + mem_errors;
    beats_before = beats_seen;
    check_beats_before = check_beats_seen;
    mem_beats_before = mem_beats;
    first_beat_cycle = 0;
    checking = 1'b1;
    start = cycle;
    cmd_queue.push_back(command);
    for (int unsigned i = 0; i < check_count; i++) begin
      rd_cmd_t check_command;
      check_command = random_check_command(128);
      check_command.rows = 9'(1);
      check_command.row_bytes = 16'd2048;
      check_command.base = 40'(CHECK_REGION) | 40'(64'h100_0000 + 64'd4096 * i);
      check_queue.push_back(check_command);
    end
    drain(2000000, name);
    span = last_beat_cycle - first_beat_cycle + 1;
    permille = int'(longint'(mem_beats - mem_beats_before) * 1000 / span);
    $display(
        "[%0t] test %s: %0d AXI beats, %0d output beats in %0d cycles (%0d.%03d AXI beats per cycle), first beat after %0d cycles, max %0d outstanding",
        $time, name, mem_beats - mem_beats_before,
        beats_seen - beats_before + check_beats_seen - check_beats_before, span, permille / 1000,
        permille % 1000, first_beat_cycle - start, mem_max_outstanding);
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
  // With check commands the abort waits for check bursts to be outstanding, so they are
  // drained and discarded beside the loader's.
  task automatic abort_once(string name, int unsigned round, bit with_check);
    longint unsigned start;
    int unsigned dropped_start;
    int unsigned wait_outstanding;
    int unsigned wait_check;
    checking = 1'b1;
    for (int unsigned i = 0; i < 12; i++) begin
      cmd_queue.push_back(random_command(8192, 8));
    end
    if (with_check) begin
      for (int unsigned i = 0; i < 12; i++) begin
        check_queue.push_back(random_check_command(128));
      end
    end
    wait_outstanding = 1 + $urandom % 16;
    wait_check = with_check ? 1 + $urandom % 6 : 0;
    start = cycle;
    while ((mem_outstanding < wait_outstanding || check_outstanding < wait_check) &&
           cycle - start < 100000) begin
      @(posedge clk);
    end
    repeat ($urandom % 8) @(posedge clk);
    if (mem_outstanding == 0) begin
      report($sformatf("%s: no burst outstanding before abort", name));
    end
    if (with_check && check_outstanding == 0) begin
      report($sformatf("%s: no check burst outstanding before abort", name));
    end
    $display(
        "[%0t] test %s: abort %0d with %0d bursts outstanding (%0d check), ARVALID %0d, %0d + %0d commands queued",
        $time, name, round, mem_outstanding, check_outstanding, arvalid, cmd_queue.size(),
        check_queue.size());
    arready_percent = 20;
    dropped_start   = beats_dropped + check_beats_dropped;
    job_bus.abort <= 1'b1;
    @(posedge clk);
    start = cycle;
    while (!(job_bus.rdma_idle && mem_outstanding == 0 && cmd_queue.size() == 0 &&
             check_queue.size() == 0) && cycle - start < 100000) begin
      @(posedge clk);
      if (chance(2)) begin
        cmd_queue.push_back(random_command(512, 4));
      end
      if (with_check && chance(2)) begin
        check_queue.push_back(random_check_command(32));
      end
    end
    if (!job_bus.rdma_idle || mem_outstanding != 0) begin
      report($sformatf("%s: not idle after abort (%0d bursts outstanding)", name, mem_outstanding));
    end
    $display("[%0t] test %s: idle %0d cycles after abort, %0d beats offered under abort", $time,
             name, cycle - start, beats_dropped + check_beats_dropped - dropped_start);
    if (beats_dropped + check_beats_dropped - dropped_start > 2) begin
      report($sformatf(
             "%s: %0d beats offered under abort",
             name,
             beats_dropped + check_beats_dropped - dropped_start
             ));
    end
    job_bus.abort <= 1'b0;
    expected.delete();
    check_expected.delete();
    clear_rows();
    @(posedge clk);
    arready_percent = 80;
  endtask

  task automatic abort_test(string name, int unsigned rounds, bit with_check = 1'b0);
    int unsigned errors_start;
    errors_start = errors + mem_errors;
    $display("[%0t] test %s", $time, name);
    for (int unsigned round = 0; round < rounds; round++) begin
      abort_once(name, round, with_check);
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
      check_queue.push_back(random_check_command(128));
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
    check_queue.delete();
    check_expected.delete();
    clear_rows();
    repeat (3) begin
      @(posedge clk);
      #0.5;
      if (arvalid || rready || beat.valid || cmd.ready || check_beat.valid || check_cmd.ready) begin
        report($sformatf("%s: valid or ready high in reset", name));
      end
      if (!job_bus.rdma_idle) begin
        report($sformatf("%s: rdma_idle low in reset", name));
      end
    end
    // Present a command on each stream in the first cycle after reset
    cmd_valid_percent   = 100;
    check_valid_percent = 100;
    cmd_queue.push_back(random_command(2048, 4));
    check_queue.push_back(random_check_command(64));
    rst_n = 1'b1;
    @(posedge clk);
    #0.5;
    if (!cmd.valid || !check_cmd.valid) begin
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
    check_valid_percent = 100;
    beat_ready_percent = 100;
    track_rows = 1'b1;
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

    // Check and loader commands together
    set_axi(0, 200, 70, 80);
    cmd_valid_percent   = 60;
    check_valid_percent = 60;
    beat_ready_percent  = 70;
    random_traffic("check_random", 60, 8192, 4, 80);
    set_axi(0, 100, 90, 90);
    check_valid_percent = 90;
    beat_ready_percent  = 90;
    random_traffic("check_short", 0, 48, 1, 150, 2);
    random_traffic("check_short_rows", 120, 48, 24, 60, 3);

    // Check beats queued behind stalled loader beats
    set_axi(0, 200, 100, 100);
    beat_ready_percent = 15;
    random_traffic("check_backpressure", 30, 2048, 6, 40);

    // Check issue priority
    set_axi(0, 200, 100, 100);
    cmd_valid_percent   = 100;
    check_valid_percent = 100;
    beat_ready_percent  = 100;
    priority_test("check_priority");
    beat_ready_percent = 50;
    priority_test("check_priority_stalled");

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

    // Read errors on both streams, each check beat failing alone
    begin
      int unsigned errors_start = errors + mem_errors;
      int unsigned err_start = err_beats;
      int unsigned check_err_start = check_err_beats;
      $display("[%0t] test check_read_errors", $time);
      set_axi(0, 150, 80, 80);
      beat_ready_percent = 80;
      check_valid_percent = 70;
      checking = 1'b1;
      for (int unsigned i = 0; i < 60; i++) begin
        rd_cmd_t command;
        command = random_command(4096, 4);
        mark_bad(longint'(command.base) + longint'($urandom % int'(command.row_bytes)),
                 1 + $urandom % 18);
        cmd_queue.push_back(command);
        command = random_check_command(128);
        mark_bad(longint'(command.base) + longint'($urandom % int'(command.row_bytes)),
                 1 + $urandom % 3);
        check_queue.push_back(command);
      end
      drain(120 * 40000, "check_read_errors");
      $display("[%0t] test check_read_errors: %0d loader and %0d check beats with err", $time,
               err_beats - err_start, check_err_beats - check_err_start);
      if (check_err_beats == check_err_start || err_beats == err_start) begin
        report("check_read_errors: a stream without a beat with err");
      end
      finish_test("check_read_errors", errors_start);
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
    // The check stream's aligned rows take one beat a cycle like the loader's.
    check_valid_percent = 100;
    throughput("throughput_check_mixed",
               '{
                   stream: STREAM_CUR,
                   tx: 5'd3,
                   ty: 5'd4,
                   base: 40'h12_3450_0000,
                   row_bytes: 16'd4096,
                   rows: 9'd24,
                   stride: 26'd8192
               },
               950, 48);

    // Abort with bursts in flight, then a new job
    set_axi(20, 200, 80, 90);
    beat_ready_percent  = 60;
    cmd_valid_percent   = 80;
    check_valid_percent = 80;
    abort_test("abort", 8);
    random_traffic("after_abort", 20, 4096, 4);
    abort_test("abort_check", 8, 1'b1);
    random_traffic("after_abort_check", 20, 4096, 4, 30);

    // Reset in mid-traffic, then a new job
    set_axi(20, 200, 80, 90);
    reset_test("reset");
    random_traffic("after_reset", 20, 4096, 4, 20);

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
