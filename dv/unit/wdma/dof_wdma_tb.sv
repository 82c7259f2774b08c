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
  int hold_burst = -1;
  bit hold_release = 1'b0;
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

  burst_t aw_queue[$];
  response_t b_queue[$];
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
    hold_burst = -1;
    hold_release = 1'b0;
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

      // Address channel
      if (awvalid && !aw_pending && abort_seen && cycle > abort_cycle) begin
        aw_after_abort = 1'b1;
      end
      if (awvalid && awready) begin
        aw_queue.push_back('{addr: awaddr, beats: int'(awlen) + 1, index: aw_total});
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
            check(w_beat_in_burst + 1 == aw_queue[0].beats, "WLAST on the burst's last beat");
            b_queue.push_back('{index: aw_queue[0].index,
                              due: cycle + 1 + $urandom_range(b_latency_max, b_latency_min)});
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
      if (!bvalid && b_queue.size() != 0 && cycle >= b_queue[0].due &&
          (b_queue[0].index != hold_burst || hold_release)) begin
        bvalid = 1'b1;
        bresp  = AXI_RESP_OKAY;
        foreach (error_burst[entry]) begin
          if (error_burst[entry] == b_queue[0].index) begin
            bresp = ($urandom_range(1, 0) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          end
        end
      end
      b_take = bvalid && bready;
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
    hold_burst = 4;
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
    hold_burst = 1;
    start_job(32'd0);
    add_command(40'h00_7100_0000, 512, 11, 1'b1);
    wait_cycles(300);
    check(events.size() == 0 && done_pulses == 0, "no timeout when WTIMEOUT is 0");
    hold_release = 1'b1;
    wait_done(200, "held job without timeout");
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
    test_abort(12);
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
