// Write DMA testbench

module dof_wdma_tb;
  import dof_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Unit side
  dof_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_cmd_t)
  ) cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(wr_beat_t)
  ) beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) wdma_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // AXI4 write channels
  logic                  awvalid;
  logic                  awready = 1'b0;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready = 1'b0;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid = 1'b0;
  logic                  bready;
  logic [           1:0] bresp = 2'b00;

  dof_wdma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job_bus.wdma),
      .cmd          (cmd.dst),
      .beat         (beat.dst),
      .wdma_event   (wdma_event.src),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (bresp)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Memory side settings
  int awready_percent = 100;
  int wready_percent = 100;
  int b_latency_max = 0;
  int b_latency_min = 0;
  int error_burst[$];
  bit held_bursts[int];
  bit hold_release = 1'b0;
  int response_delay[int];
  int exokay_percent = 0;
  int event_ready_percent = 100;

  // Source settings
  int cmd_valid_percent = 100;
  int beat_valid_percent = 100;

  // Reference memory and observed memory
  logic [7:0] expected_memory[logic [AXI_ADDR_W-1:0]];
  logic [7:0] written_memory[logic [AXI_ADDR_W-1:0]];

  // Observed bursts
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    int index;
  } burst_t;

  typedef struct {
    int index;
    int unsigned due;
  } response_t;

  // Life of one burst, in address-channel order
  typedef struct {
    int unsigned last_cycle;
    int unsigned response_cycle;
    bit responded;
    bit failed;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } burst_record_t;

  // Command as queued, for the tile of each burst
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int bytes;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } command_record_t;

  burst_t aw_queue[$];
  response_t b_queue[$];
  burst_record_t burst_log[int];
  command_record_t command_log[$];
  int bready_low_count = 0;
  int open_peak = 0;
  int aw_total = 0;
  int b_total = 0;
  int w_beats = 0;
  int w_beat_in_burst = 0;
  int unsigned first_w_cycle = 0;
  int unsigned last_w_cycle = 0;
  err_event_t events[$];
  int done_pulses = 0;
  int unsigned done_cycle = 0;
  int bursts_at_done = 0;
  int events_at_done = 0;

  // Abort observation
  bit abort_seen = 1'b0;
  int unsigned abort_cycle = 0;
  bit aw_after_abort = 1'b0;
  bit strobe_after_abort = 1'b0;
  bit aw_presented_before = 1'b0;
  bit w_presented_before = 1'b0;

  // Reset the memory side
  task automatic clear_memory_side();
    aw_queue.delete();
    b_queue.delete();
    events.delete();
    written_memory.delete();
    expected_memory.delete();
    aw_total = 0;
    b_total = 0;
    w_beats = 0;
    w_beat_in_burst = 0;
    done_pulses = 0;
    first_w_cycle = 0;
    last_w_cycle = 0;
    error_burst.delete();
    held_bursts.delete();
    hold_release = 1'b0;
    response_delay.delete();
    exokay_percent = 0;
    burst_log.delete();
    command_log.delete();
    bready_low_count = 0;
    open_peak = 0;
    abort_seen = 1'b0;
    aw_after_abort = 1'b0;
    strobe_after_abort = 1'b0;
  endtask

  // Model the write subordinate
  // Ready outputs change at the negative edge, so a transfer seen there with the new ready is
  // the one the next rising edge takes; the response valid is driven here and its transfer
  // is known one negative edge ahead.
  bit aw_pending = 1'b0;
  bit w_pending = 1'b0;
  bit b_take = 1'b0;
  bit response_free;

  // Find the tile of a burst from the command that holds its address
  function automatic void log_burst_address(input int index, input logic [AXI_ADDR_W-1:0] addr);
    burst_record_t record;
    record = '{
        last_cycle: 0,
        response_cycle: 0,
        responded: 1'b0,
        failed: 1'b0,
        tx: '1,
        ty: '1
    };
    foreach (command_log[entry]) begin
      if (addr >= command_log[entry].addr &&
          addr < command_log[entry].addr + AXI_ADDR_W'(command_log[entry].bytes)) begin
        record.tx = command_log[entry].tx;
        record.ty = command_log[entry].ty;
      end
    end
    burst_log[index] = record;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      awready = 1'b0;
      wready = 1'b0;
      bvalid = 1'b0;
      aw_pending = 1'b0;
      w_pending = 1'b0;
      b_take = 1'b0;
    end else begin
      awready = $urandom_range(99, 0) < awready_percent;
      wready  = $urandom_range(99, 0) < wready_percent;

      // Watch response readiness and the outstanding count
      // Handshakes seen here complete at the next rising edge, so a burst counts as open from
      // the edge that took its address to the edge that takes its response.
      if (aw_total - b_total - int'(b_take) > 0 && !bready) begin
        bready_low_count++;
      end
      if (aw_total - b_total - int'(b_take) > open_peak) begin
        open_peak = aw_total - b_total - int'(b_take);
      end

      // Address channel
      if (awvalid && !aw_pending && abort_seen && cycle > abort_cycle) begin
        aw_after_abort = 1'b1;
      end
      if (awvalid && awready) begin
        aw_queue.push_back('{addr: awaddr, beats: int'(awlen) + 1, index: aw_total});
        log_burst_address(aw_total, awaddr);
        aw_total++;
      end
      aw_pending = awvalid && !awready;

      // Data channel
      if (wvalid && !w_pending && abort_seen && cycle > abort_cycle && wstrb != '0) begin
        strobe_after_abort = 1'b1;
      end
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          check(0, "W beat without an accepted address");
        end else begin
          for (int lane = 0; lane < AXI_STRB_W; lane++) begin
            if (wstrb[lane]) begin
              written_memory[aw_queue[0].addr + AXI_ADDR_W'(16 * w_beat_in_burst + lane)] =
                  wdata[8*lane+:8];
            end
          end
          if (w_beats == 0) begin
            first_w_cycle = cycle;
          end
          last_w_cycle = cycle;
          w_beats++;
          if (wlast) begin
            int unsigned latency;
            check(w_beat_in_burst + 1 == aw_queue[0].beats, "WLAST on the burst's last beat");
            latency = $urandom_range(b_latency_max, b_latency_min);
            if (response_delay.exists(aw_queue[0].index)) begin
              latency = response_delay[aw_queue[0].index];
            end
            burst_log[aw_queue[0].index].last_cycle = cycle + 1;
            b_queue.push_back('{index: aw_queue[0].index, due: cycle + 1 + latency});
            void'(aw_queue.pop_front());
            w_beat_in_burst = 0;
          end else begin
            w_beat_in_burst++;
          end
        end
      end
      w_pending = wvalid && !wready;

      // Response channel
      if (b_take) begin
        b_total++;
        void'(b_queue.pop_front());
        bvalid = 1'b0;
      end
      response_free = b_queue.size() != 0 &&
          (!held_bursts.exists(b_queue[0].index) || hold_release);
      if (!bvalid && response_free && cycle >= b_queue[0].due) begin
        bvalid = 1'b1;
        bresp  = AXI_RESP_OKAY;
        if (exokay_percent != 0 && $urandom_range(99, 0) < exokay_percent) begin
          bresp = AXI_RESP_EXOKAY;
        end
        foreach (error_burst[entry]) begin
          if (error_burst[entry] == b_queue[0].index) begin
            bresp = ($urandom_range(1, 0) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          end
        end
      end
      b_take = bvalid && bready;
      if (b_take) begin
        burst_log[b_queue[0].index].responded = 1'b1;
        burst_log[b_queue[0].index].response_cycle = cycle + 1;
        burst_log[b_queue[0].index].failed = bresp[1];
      end
    end
  end

  // Take error events and completion
  always @(negedge clk) begin
    if (!rst_n) begin
      wdma_event.ready = 1'b0;
    end else begin
      wdma_event.ready = $urandom_range(99, 0) < event_ready_percent;
      if (wdma_event.valid && wdma_event.ready) begin
        events.push_back(wdma_event.data);
      end
      if (job_bus.writes_done) begin
        done_pulses++;
        done_cycle = cycle;
        bursts_at_done = b_total;
        events_at_done = events.size();
      end
    end
  end

  // Source commands and beats
  wr_cmd_t cmd_list[$];
  wr_beat_t beat_list[$];
  bit cmd_take = 1'b0;
  bit beat_take = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      cmd.valid  = 1'b0;
      beat.valid = 1'b0;
      cmd_take   = 1'b0;
      beat_take  = 1'b0;
    end else begin
      if (cmd_take) begin
        void'(cmd_list.pop_front());
        cmd.valid = 1'b0;
      end
      if (beat_take) begin
        void'(beat_list.pop_front());
        beat.valid = 1'b0;
      end
      if (!cmd.valid) begin
        cmd.valid = cmd_list.size() != 0 && $urandom_range(99, 0) < cmd_valid_percent;
      end
      if (!beat.valid) begin
        beat.valid = beat_list.size() != 0 && $urandom_range(99, 0) < beat_valid_percent;
      end
      cmd.data  = cmd.valid ? cmd_list[0] : '0;
      beat.data = beat.valid ? beat_list[0] : '0;
      cmd_take  = cmd.valid && cmd.ready;
      beat_take = beat.valid && beat.ready;
    end
  end

  // Queue one command with its beats and expected bytes
  task automatic add_command(input logic [AXI_ADDR_W-1:0] addr, input int bytes, input int index,
                             input bit job_last);
    int beats;
    beats = (bytes + 15) / 16;
    cmd_list.push_back('{tx: TILE_X_W'(index % 32), ty: TILE_Y_W'(index / 32), addr: addr,
                       bytes: 16'(bytes), job_last: job_last});
    command_log.push_back('{addr: addr, bytes: bytes, tx: TILE_X_W'(index % 32),
                          ty: TILE_Y_W'(index / 32)});
    for (int number = 0; number < beats; number++) begin
      wr_beat_t entry;
      entry.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      entry.strb = (number == beats - 1 && bytes % 16 == 8) ? 16'h00FF : 16'hFFFF;
      entry.last = number == beats - 1;
      beat_list.push_back(entry);
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        if (entry.strb[lane]) begin
          expected_memory[addr+AXI_ADDR_W'(16*number+lane)] = entry.data[8*lane+:8];
        end
      end
    end
  endtask

  // Queue a job of random commands, some of them across 4 KB boundaries
  task automatic add_job(input int commands, input int first_index);
    logic [AXI_ADDR_W-1:0] addr;
    for (int number = 0; number < commands; number++) begin
      int bytes;
      bytes = 8 * $urandom_range(224, 1);
      if (number % 3 == 0) begin
        addr = {8'h12, 20'($urandom()), 12'h000} - AXI_ADDR_W'(16 * $urandom_range(20, 1));
      end else begin
        addr = {8'h34, 20'($urandom()), 8'($urandom()), 4'h0};
      end
      add_command(addr, bytes, first_index + number, number == commands - 1);
    end
  endtask

  // Compare memories
  task automatic check_memory(input string what);
    int mismatches = 0;
    int missing = 0;
    int extra = 0;
    foreach (expected_memory[addr]) begin
      if (!written_memory.exists(addr)) begin
        missing++;
      end else if (written_memory[addr] !== expected_memory[addr]) begin
        mismatches++;
      end
    end
    foreach (written_memory[addr]) begin
      if (!expected_memory.exists(addr)) begin
        extra++;
      end
    end
    check(mismatches == 0 && missing == 0 && extra == 0, $sformatf(
          "%s: %0d wrong, %0d missing, %0d extra bytes", what, mismatches, missing, extra));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_done(input int limit, input string what);
    int count = 0;
    while (done_pulses == 0 && count < limit) begin
      @(negedge clk);
      count++;
    end
    check(done_pulses == 1, $sformatf("%s: writes_done pulsed", what));
  endtask

  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    job_bus.abort = 1'b0;
    wait_cycles(length);
    cmd_list.delete();
    beat_list.delete();
    clear_memory_side();
    rst_n = 1'b1;
  endtask

  task automatic start_job(input logic [31:0] wtimeout);
    job_bus.par.wtimeout = wtimeout;
    job_bus.start = 1'b1;
    wait_cycles(1);
    job_bus.start = 1'b0;
  endtask

  // Job bus stand-in
  initial begin
    job_bus.start = 1'b0;
    job_bus.abort = 1'b0;
    job_bus.job   = '0;
    job_bus.par   = '0;
  end

  // Random traffic with backpressure on every channel
  task automatic test_random(input int jobs);
    $display("test: random traffic");
    for (int job = 0; job < jobs; job++) begin
      clear_memory_side();
      awready_percent = 30 + $urandom_range(70, 0);
      wready_percent = 30 + $urandom_range(70, 0);
      b_latency_max = $urandom_range(60, 0);
      cmd_valid_percent = 40 + $urandom_range(60, 0);
      beat_valid_percent = 40 + $urandom_range(60, 0);
      event_ready_percent = 50;
      start_job(32'd0);
      add_job(12, 32 * job);
      wait_done(40000, $sformatf("random job %0d", job));
      check(bursts_at_done == aw_total, "every response in before writes_done");
      wait_cycles(4);
      check(job_bus.wdma_idle === 1'b1, "idle after the job");
      check(events.size() == 0, "no events without errors");
      check_memory($sformatf("random job %0d", job));
    end
  endtask

  // Full rate with ready memory
  task automatic test_rate();
    int  beats;
    real rate;
    $display("test: write rate");
    clear_memory_side();
    awready_percent = 100;
    wready_percent = 100;
    b_latency_max = 30;
    b_latency_min = 30;
    cmd_valid_percent = 100;
    beat_valid_percent = 100;
    event_ready_percent = 100;
    start_job(32'd0);
    for (int number = 0; number < 8; number++) begin
      add_command(40'h00_5000_0000 + 40'(number * 2048), 1792, number, number == 7);
    end
    wait_done(4000, "rate job");
    beats = 8 * 112;
    rate  = real'(beats) / real'(last_w_cycle - first_w_cycle + 1);
    $display("MEASURE wdma_beats_per_cycle %0.3f", rate);
    check(rate >= 0.95, $sformatf("W rate %0.3f beats per cycle", rate));
    check_memory("rate job");
    b_latency_min = 0;
  endtask

  // Write errors and responses after a timeout
  task automatic test_errors();
    $display("test: write errors and timeout");
    clear_memory_side();
    awready_percent = 80;
    wready_percent = 80;
    b_latency_max = 10;
    event_ready_percent = 30;
    error_burst.push_back(1);
    error_burst.push_back(4);
    start_job(32'd0);
    add_command(40'h00_6000_0000, 512, 3, 1'b0);
    add_command(40'h00_6000_1000, 512, 40, 1'b0);
    add_command(40'h00_6000_2000, 64, 77, 1'b1);
    wait_done(5000, "error job");
    check(events_at_done == 2, $sformatf("%0d error events before writes_done", events_at_done));
    if (events.size() == 2) begin
      check(events[0].code == ERR_WRITE && events[0].tx == 5'd3 && events[0].ty == 5'd0,
            "first write error names tile (3, 0)");
      check(events[1].code == ERR_WRITE && events[1].tx == 5'd13 && events[1].ty == 5'd2,
            "second write error names tile (13, 2)");
    end
    check_memory("error job");

    // Hold one response past the timeout
    clear_memory_side();
    b_latency_max = 20;
    held_bursts[4] = 1'b1;
    event_ready_percent = 100;
    start_job(32'd60);
    add_command(40'h00_7000_0000, 1024, 9, 1'b0);
    add_command(40'h00_7000_0800, 256, 10, 1'b1);
    wait_cycles(400);
    check(done_pulses == 0, "no writes_done while a response is held");
    check(events.size() == 1, $sformatf("%0d timeout events for one held burst", events.size()));
    if (events.size() == 1) begin
      check(events[0].code == ERR_WTIMEOUT && events[0].tx == 5'd10,
            "timeout names the burst's tile");
    end
    check(job_bus.wdma_idle === 1'b0, "busy while a burst is outstanding");
    hold_release = 1'b1;
    wait_done(200, "held job");
    check(events.size() == 1, "timeout reported once");
    check_memory("held job");

    // Hold with the timeout disabled
    clear_memory_side();
    held_bursts[1] = 1'b1;
    start_job(32'd0);
    add_command(40'h00_7100_0000, 512, 11, 1'b1);
    wait_cycles(300);
    check(events.size() == 0 && done_pulses == 0, "no timeout when WTIMEOUT is 0");
    hold_release = 1'b1;
    wait_done(200, "held job without timeout");
  endtask

  // Compare error events with the bursts' responses
  // Every failed response gives one write-error event, in response order. Every burst whose
  // response came later than wtimeout + 1 cycles after its last beat gives one timeout event,
  // before its write error and in burst order.
  task automatic check_events(input int wtimeout, input string what);
    int burst_of_tile[int];
    int expected_errors[$];
    int write_position[int];
    int timeout_position[int];
    int error_count = 0;
    int failed_count;
    int late_count = 0;
    int timeout_count = 0;
    int last_timeout = -1;
    int order_faults = 0;
    int late_faults = 0;
    int repeat_faults = 0;
    int other_codes = 0;
    int missing = 0;
    bit tiles_unique = 1'b1;

    // Map tiles to bursts
    for (int index = 0; index < aw_total; index++) begin
      int tile;
      tile = 32 * int'(burst_log[index].ty) + int'(burst_log[index].tx);
      if (burst_of_tile.exists(tile)) begin
        tiles_unique = 1'b0;
      end
      burst_of_tile[tile] = index;
      if (burst_log[index].failed) begin
        expected_errors.push_back(index);
      end
    end
    check(tiles_unique, $sformatf("%s: one burst per tile", what));

    // Walk the events in arrival order
    foreach (events[position]) begin
      int tile;
      int index;
      tile  = 32 * int'(events[position].ty) + int'(events[position].tx);
      index = burst_of_tile.exists(tile) ? burst_of_tile[tile] : -1;
      if (events[position].code == ERR_WRITE) begin
        if (error_count < expected_errors.size() && index == expected_errors[error_count]) begin
          write_position[index] = position;
        end else begin
          order_faults++;
        end
        error_count++;
      end else if (events[position].code == ERR_WTIMEOUT) begin
        timeout_count++;
        if (index < 0) begin
          late_faults++;
        end else if (timeout_position.exists(index)) begin
          repeat_faults++;
        end else begin
          timeout_position[index] = position;
          if (burst_log[index].responded && burst_log[index].response_cycle -
              burst_log[index].last_cycle <= wtimeout + 1) begin
            late_faults++;
          end
          if (index < last_timeout) begin
            order_faults++;
          end
          last_timeout = index;
        end
      end else begin
        other_codes++;
      end
    end

    // Count late bursts and their reports
    for (int index = 0; index < aw_total; index++) begin
      if (burst_log[index].responded &&
          burst_log[index].response_cycle - burst_log[index].last_cycle > wtimeout + 1) begin
        late_count++;
        if (!timeout_position.exists(index)) begin
          missing++;
        end else if (burst_log[index].failed) begin
          order_faults += int'(write_position[index] < timeout_position[index]);
        end
      end
    end

    $display("  %s: %0d bursts, %0d write errors, %0d late, %0d timeouts reported", what, aw_total,
             expected_errors.size(), late_count, timeout_count);
    failed_count = expected_errors.size();
    check(error_count == failed_count, $sformatf(
          "%s: %0d write-error events for %0d failed responses", what, error_count, failed_count));
    check(order_faults == 0, $sformatf("%s: %0d events out of order", what, order_faults));
    check(late_faults == 0, $sformatf(
          "%s: %0d timeouts of bursts answered in time", what, late_faults));
    check(repeat_faults == 0, $sformatf("%s: %0d timeouts reported twice", what, repeat_faults));
    check(other_codes == 0, $sformatf("%s: %0d events of other codes", what, other_codes));
    check(missing == 0, $sformatf(
          "%s: %0d of %0d late bursts without a timeout", what, missing, late_count));
  endtask

  // Check the burst accounting of a finished job
  task automatic check_accounting(input string what);
    check(bursts_at_done == aw_total && aw_queue.size() == 0 && b_queue.size() == 0, $sformatf(
          "%s: %0d addresses, %0d responses at writes_done", what, aw_total, bursts_at_done));
    check(events_at_done == events.size(), $sformatf(
          "%s: %0d events before writes_done, %0d in all", what, events_at_done, events.size()));
    check(bready_low_count == 0, $sformatf(
          "%s: bready low in %0d cycles with a burst outstanding", what, bready_low_count));
    check(open_peak <= AXI_MAX_OUTSTANDING, $sformatf(
          "%s: up to %0d bursts outstanding", what, open_peak));
  endtask

  // Queue one-burst commands of the given beats, each on its own tile
  task automatic add_bursts(input logic [AXI_ADDR_W-1:0] base, input int first, input int count,
                            input int beats, input bit job_last);
    for (int index = first; index < first + count; index++) begin
      add_command(base + AXI_ADDR_W'(256 * index), 16 * beats, index,
                  job_last && index == first + count - 1);
    end
  endtask

  // Fail a range of bursts, passing the last of each period when a period is given
  task automatic fail_bursts(input int first, input int count, input int period);
    for (int index = first; index < first + count; index++) begin
      if (period == 0 || (index - first) % period != period - 1) begin
        error_burst.push_back(index);
      end
    end
  endtask

  // Wait while the event consumer is stalled and note how close the queue gets to its limit
  // A burst is issued only while the queue has room for a timeout of every burst not yet scanned
  // and a write error of every burst not yet reported. Held events plus outstanding bursts never
  // exceed that reservation, so a peak above EVENT_DEPTH - 2 shows issue held back at the limit.
  int event_peak = 0;
  int claim_peak = 0;

  task automatic stall_events(input int length);
    event_ready_percent = 0;
    event_peak = 0;
    claim_peak = 0;
    repeat (length) begin
      @(negedge clk);
      if (int'(u_dut.event_count) > event_peak) begin
        event_peak = int'(u_dut.event_count);
      end
      if (int'(u_dut.event_count) + int'(u_dut.outstanding) > claim_peak) begin
        claim_peak = int'(u_dut.event_count) + int'(u_dut.outstanding);
      end
    end
    $display("  stalled %0d cycles, up to %0d events held, %0d with outstanding bursts", length,
             event_peak, claim_peak);
    check(claim_peak > int'(u_dut.EVENT_DEPTH) - 2, $sformatf(
          "stall reached the event queue limit (%0d of %0d)", claim_peak, u_dut.EVENT_DEPTH));
  endtask

  // Fill the event queue with errors and timeouts while its consumer is stalled
  // Every burst gets its own tile so each event names exactly one burst.
  task automatic test_event_limit();
    $display("test: error events with the event queue at its limit");

    // Fail prompt responses behind two late bursts
    clear_memory_side();
    awready_percent = 100;
    wready_percent = 100;
    b_latency_min = 0;
    b_latency_max = 6;
    cmd_valid_percent = 100;
    beat_valid_percent = 100;
    exokay_percent = 50;
    start_job(32'd48);
    add_bursts(40'h00_8000_0000, 0, 4, 16, 1'b0);
    add_bursts(40'h00_8000_0000, 4, 56, 2, 1'b1);
    response_delay[0] = 70;
    response_delay[1] = 70;
    error_burst.push_back(0);
    fail_bursts(2, 58, 5);
    stall_events(800);
    event_ready_percent = 60;
    wait_done(20000, "errors at the limit");
    check_accounting("errors at the limit");
    check_events(48, "errors at the limit");
    check_memory("errors at the limit");

    // Time out sixteen bursts behind a held one, after ten failed ones
    clear_memory_side();
    b_latency_max  = 4;
    exokay_percent = 50;
    start_job(32'd32);
    add_bursts(40'h00_9000_0000, 0, 40, 2, 1'b1);
    held_bursts[10] = 1'b1;
    fail_bursts(0, 10, 0);
    fail_bursts(10, 30, 2);
    stall_events(500);
    event_ready_percent = 100;
    wait_cycles(300);
    check(done_pulses == 0, "no writes_done while a response is held");
    hold_release = 1'b1;
    wait_done(20000, "timeouts at the limit");
    check_accounting("timeouts at the limit");
    check_events(32, "timeouts at the limit");
    check_memory("timeouts at the limit");

    // Keep the consumer stalled while the held burst and the bursts behind it answer
    clear_memory_side();
    b_latency_max = 4;
    start_job(32'd32);
    add_bursts(40'h00_9100_0000, 0, 60, 2, 1'b1);
    held_bursts[10] = 1'b1;
    fail_bursts(0, 10, 0);
    fail_bursts(10, 50, 4);
    fork
      stall_events(900);
      begin
        wait_cycles(400);
        hold_release = 1'b1;
      end
    join
    event_ready_percent = 50;
    wait_done(20000, "responses during the stall");
    check_accounting("responses during the stall");
    check_events(32, "responses during the stall");
    check_memory("responses during the stall");
    event_ready_percent = 100;
    b_latency_min = 0;
  endtask

  // Stall the event consumer in long random windows under random errors and latencies
  task automatic test_event_stalls(input int jobs);
    $display("test: error events under long consumer stalls");
    for (int job = 0; job < jobs; job++) begin
      int wtimeout;
      int count;
      int error_percent;
      clear_memory_side();
      error_percent = (job % 2 == 0) ? 50 : 100;
      awready_percent = 60 + $urandom_range(40, 0);
      wready_percent = 60 + $urandom_range(40, 0);
      cmd_valid_percent = 100;
      beat_valid_percent = 80;
      wtimeout = $urandom_range(64, 16);
      b_latency_min = 0;
      b_latency_max = 2 * wtimeout;
      exokay_percent = 30;
      start_job(32'(wtimeout));
      for (int index = 0; index < 64; index++) begin
        add_command(40'h00_A000_0000 + 40'(65536 * job + 256 * index), 16 * $urandom_range(4, 1),
                    index, index == 63);
        if ($urandom_range(99, 0) < error_percent) begin
          error_burst.push_back(index);
        end
      end

      // Alternate stalls and short runs until the job ends
      count = 0;
      while (done_pulses == 0 && count < 40000) begin
        int stall_length;
        int run_length;
        stall_length = $urandom_range(600, 100);
        run_length = $urandom_range(200, 20);
        event_ready_percent = 0;
        wait_cycles(stall_length);
        event_ready_percent = $urandom_range(100, 30);
        for (int step = 0; step < run_length && done_pulses == 0; step++) begin
          wait_cycles(1);
        end
        count += stall_length + run_length;
      end
      check(done_pulses == 1, $sformatf("stall job %0d: writes_done pulsed", job));
      check_accounting($sformatf("stall job %0d", job));
      check_events(wtimeout, $sformatf("stall job %0d", job));
      check_memory($sformatf("stall job %0d", job));
    end
    event_ready_percent = 100;
    beat_valid_percent  = 100;
  endtask

  // Answer one-beat bursts on either side of the timeout
  // Each response comes from one cycle before the deadline to four after it, so a late burst
  // often sits right behind the burst the unit has just timed out or retired.
  task automatic test_timeout_edges(input int jobs);
    int on_time_edge = 0;
    int late_edge = 0;
    $display("test: responses on either side of the timeout");
    for (int job = 0; job < jobs; job++) begin
      int wtimeout;
      int delay;
      clear_memory_side();
      wtimeout = (job % 4 == 0) ? 1 : $urandom_range(12, 1);
      awready_percent = 100;
      wready_percent = (job % 3 == 0) ? 100 : 80;
      cmd_valid_percent = 100;
      beat_valid_percent = 100;
      event_ready_percent = (job % 2 == 0) ? 100 : 20;
      start_job(32'(wtimeout));
      add_bursts(40'h00_B000_0000 + 40'(65536 * job), 0, 40, 1, 1'b1);

      // Set response latencies of wtimeout - 1 to wtimeout + 4
      // A latency of L gives a response L + 1 cycles after the last beat when the channel is free.
      for (int index = 0; index < 40; index++) begin
        response_delay[index] = wtimeout - 1 + $urandom_range(2, 0) + ((index % 7 == 0) ? 3 : 0);
      end
      fail_bursts(0, 40, 3);

      wait_done(20000, $sformatf("edge job %0d", job));
      check_accounting($sformatf("edge job %0d", job));
      check_events(wtimeout, $sformatf("edge job %0d", job));
      check_memory($sformatf("edge job %0d", job));

      // Count responses on the deadline and one cycle past it
      for (int index = 0; index < aw_total; index++) begin
        if (burst_log[index].responded) begin
          delay = int'(burst_log[index].response_cycle - burst_log[index].last_cycle);
          on_time_edge += int'(delay == wtimeout + 1);
          late_edge += int'(delay == wtimeout + 2);
        end
      end
    end
    $display("  %0d responses on the deadline, %0d one cycle past it", on_time_edge, late_edge);
    check(on_time_edge > 0 && late_edge > 0, $sformatf(
          "responses on the deadline (%0d) and one cycle past it (%0d)", on_time_edge, late_edge));
    event_ready_percent = 100;
    wready_percent = 100;
  endtask

  // Abort with bursts outstanding
  task automatic test_abort(input int runs);
    int count;
    $display("test: abort with bursts outstanding");
    for (int run = 0; run < runs; run++) begin
      int delay;
      clear_memory_side();
      awready_percent = (run % 2 == 0) ? 100 : 70;
      wready_percent = 40 + 10 * (run % 4);
      b_latency_min = 20 * (run % 5);
      b_latency_max = b_latency_min + 40;
      cmd_valid_percent = 100;
      beat_valid_percent = (run % 3 == 0) ? 100 : 60;
      start_job(32'd0);
      add_job(20, 0);
      delay = $urandom_range(300, 20);
      count = 0;
      while ((count < delay || !u_dut.cmd_busy) && count < 5000) begin
        wait_cycles(1);
        count++;
      end

      // Raise the abort as a burst is about to be issued on every other run
      while (run % 2 == 1 && !u_dut.aw_load && count < 5000) begin
        wait_cycles(1);
        count++;
      end
      job_bus.abort = 1'b1;
      abort_seen = 1'b1;
      abort_cycle = cycle;
      count = 0;
      while (!(job_bus.wdma_idle && cmd_list.size() == 0 && beat_list.size() == 0) && count < 5000) begin
        wait_cycles(1);
        count++;
      end
      check(job_bus.wdma_idle === 1'b1, $sformatf("run %0d: idle after abort", run));
      check(u_dut.outstanding == '0, "no burst outstanding after abort");
      check(aw_total == b_total, $sformatf("%0d addresses, %0d responses", aw_total, b_total));
      check(aw_queue.size() == 0 && b_queue.size() == 0, "every burst retired");
      check(!aw_after_abort, "no new address after abort");
      check(!strobe_after_abort, "beats sent after abort carry no strobes");
      wait_cycles(2);
      job_bus.abort = 1'b0;
      abort_seen = 1'b0;
      b_latency_min = 0;

      // Run a clean job after the abort
      clear_memory_side();
      b_latency_max = 20;
      start_job(32'd0);
      add_job(4, 100);
      wait_done(20000, "job after abort");
      check_memory("job after abort");
    end
  endtask

  // Abort with error and timeout events held back by the consumer
  // The events of every burst issued before the abort must reach the consumer before idle, and
  // the job after the abort must see none of them.
  task automatic test_abort_events(input int runs);
    int count;
    int events_at_idle;
    localparam int WTIMEOUT = 40;
    $display("test: abort with error events and timeouts held back");
    for (int run = 0; run < runs; run++) begin
      clear_memory_side();
      awready_percent = 100;
      wready_percent = 60 + 10 * (run % 4);
      b_latency_min = 10 * (run % 3);
      b_latency_max = b_latency_min + 60;
      cmd_valid_percent = 100;
      beat_valid_percent = 100;
      event_ready_percent = 0;
      held_bursts[1] = 1'b1;
      held_bursts[3 + run % 4] = 1'b1;
      fail_bursts(0, 24, 3);
      start_job(32'(WTIMEOUT));
      add_bursts(40'h00_5600_0000 + 40'(run * 16384), 0, 24, 4, 1'b1);

      // Raise the abort once events are held and bursts are outstanding
      count = 0;
      while (!(u_dut.event_count >= 4 && u_dut.outstanding >= 2) && count < 5000) begin
        wait_cycles(1);
        count++;
      end
      check(count < 5000, $sformatf("run %0d: events held with bursts outstanding", run));
      job_bus.abort = 1'b1;
      abort_seen = 1'b1;
      abort_cycle = cycle;

      // Stay busy while an event is held or a response is held
      wait_cycles(300);
      check(job_bus.wdma_idle === 1'b0, $sformatf("run %0d: busy with events held", run));
      check(u_dut.event_count != '0, $sformatf("run %0d: events still queued", run));
      event_ready_percent = 40;
      wait_cycles(200);
      check(job_bus.wdma_idle === 1'b0, $sformatf("run %0d: busy with a response held", run));
      hold_release = 1'b1;
      count = 0;
      while (!job_bus.wdma_idle && count < 20000) begin
        wait_cycles(1);
        count++;
      end
      check(job_bus.wdma_idle === 1'b1, $sformatf("run %0d: idle after the abort", run));
      check(aw_total == b_total && aw_queue.size() == 0 && b_queue.size() == 0,
            $sformatf("run %0d: %0d addresses, %0d responses at idle", run, aw_total, b_total));
      check(!aw_after_abort, $sformatf("run %0d: no new address after abort", run));
      check(!strobe_after_abort, $sformatf("run %0d: beats after abort carry no strobes", run));
      check_events(WTIMEOUT, $sformatf("aborted run %0d", run));
      events_at_idle = events.size();
      wait_cycles(100);
      check(events.size() == events_at_idle, $sformatf(
            "run %0d: %0d events after idle", run, events.size() - events_at_idle));
      check(job_bus.wdma_idle === 1'b1, $sformatf("run %0d: still idle", run));
      job_bus.abort = 1'b0;
      abort_seen = 1'b0;

      // Run a clean job after the abort
      clear_memory_side();
      event_ready_percent = 100;
      b_latency_min = 0;
      b_latency_max = 20;
      start_job(32'(WTIMEOUT));
      add_job(6, 200);
      wait_done(20000, $sformatf("run %0d: job after abort", run));
      check_accounting($sformatf("run %0d: job after abort", run));
      check(events.size() == 0, $sformatf(
            "run %0d: %0d events in the job after the abort", run, events.size()));
      check_memory($sformatf("run %0d: job after abort", run));
    end
  endtask

  // Reset with traffic in flight
  task automatic test_reset();
    $display("test: reset under traffic");
    clear_memory_side();
    awready_percent = 60;
    wready_percent  = 60;
    b_latency_max   = 40;
    start_job(32'd0);
    add_job(10, 0);
    wait_cycles(150);
    apply_reset(3);
    check(!awvalid && !wvalid, "no handshake in the first cycle after reset");
    wait_cycles(1);
    check(job_bus.wdma_idle === 1'b1, "idle after reset");
    start_job(32'd0);
    add_job(5, 200);
    wait_done(20000, "job after reset");
    check_memory("job after reset");
  endtask

  // Watch what one reset edge leaves on the write channels
  // The top level holds the port low during reset; the unit must clear it at the first edge.
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    reset_edge_seen <= !rst_n;
  end

  always @(negedge clk) begin
    if (reset_edge_seen) begin
      check(!awvalid && !wvalid && !bready, "AXI handshake high after a reset edge");
    end
  end

  initial begin
    $display("dof_wdma_tb: start");
    apply_reset(4);
    test_rate();
    test_random(6);
    test_errors();
    test_timeout_edges(60);
    test_event_limit();
    test_event_stalls(8);
    test_abort(12);
    test_abort_events(8);
    test_reset();
    wait_cycles(4);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung test
  initial begin
    #20000000;
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
