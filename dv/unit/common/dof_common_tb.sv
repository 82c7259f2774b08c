// Common block testbench

module dof_common_tb;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned AGENTS = 6;
  localparam int unsigned PHASE_CYCLES = 4000;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned RATE_SLACK = 8;
  localparam int unsigned WATCHDOG_CYCLES = 50000;
  localparam int unsigned RAM_MIN_CHECKS = 1000;

  localparam string NAMES[AGENTS] = '{"fifo1", "fifo3", "fifo4", "fifo6", "skid", "fifo300"};
  localparam int unsigned CAPACITY[AGENTS] = '{1, 3, 4, 6, 2, 300};
  localparam bit FULL_RATE[AGENTS] = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1};

  logic clk;
  logic rst_n;
  int unsigned valid_percent;
  int unsigned ready_percent;
  logic produce;
  logic clear;
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  int unsigned pushes[AGENTS];
  int unsigned pops[AGENTS];
  int unsigned errors[AGENTS];
  int unsigned max_occupancy[AGENTS];
  int unsigned occupancy[AGENTS];
  int unsigned sp_checks;
  int unsigned sp_write_checks;
  int unsigned sp_errors;
  int unsigned rf_checks;
  int unsigned rf_collisions;
  int unsigned rf_errors;

  // Instantiate blocks under test
  dof_fifo_bench #(
      .WIDTH(WIDTH),
      .DEPTH(1),
      .NAME (NAMES[0])
  ) u_fifo1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes[0]),
      .pops         (pops[0]),
      .errors       (errors[0]),
      .max_occupancy(max_occupancy[0]),
      .occupancy    (occupancy[0])
  );

  dof_fifo_bench #(
      .WIDTH(WIDTH),
      .DEPTH(3),
      .NAME (NAMES[1])
  ) u_fifo3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes[1]),
      .pops         (pops[1]),
      .errors       (errors[1]),
      .max_occupancy(max_occupancy[1]),
      .occupancy    (occupancy[1])
  );

  dof_fifo_bench #(
      .WIDTH(WIDTH),
      .DEPTH(4),
      .NAME (NAMES[2])
  ) u_fifo4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes[2]),
      .pops         (pops[2]),
      .errors       (errors[2]),
      .max_occupancy(max_occupancy[2]),
      .occupancy    (occupancy[2])
  );

  dof_fifo_bench #(
      .WIDTH(WIDTH),
      .DEPTH(6),
      .NAME (NAMES[3])
  ) u_fifo6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes[3]),
      .pops         (pops[3]),
      .errors       (errors[3]),
      .max_occupancy(max_occupancy[3]),
      .occupancy    (occupancy[3])
  );

  // A buffer above 4,096 bits, held in a register-file macro
  dof_fifo_bench #(
      .WIDTH(WIDTH),
      .DEPTH(300),
      .NAME (NAMES[5])
  ) u_fifo300 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes[5]),
      .pops         (pops[5]),
      .errors       (errors[5]),
      .max_occupancy(max_occupancy[5]),
      .occupancy    (occupancy[5])
  );

  dof_skid_bench #(
      .WIDTH(WIDTH),
      .NAME (NAMES[4])
  ) u_skid (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes[4]),
      .pops         (pops[4]),
      .errors       (errors[4]),
      .max_occupancy(max_occupancy[4]),
      .occupancy    (occupancy[4])
  );

  dof_ram_bench u_ram (
      .clk            (clk),
      .sp_checks      (sp_checks),
      .sp_write_checks(sp_write_checks),
      .sp_errors      (sp_errors),
      .rf_checks      (rf_checks),
      .rf_collisions  (rf_collisions),
      .rf_errors      (rf_errors)
  );

  // Generate clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Score one phase for every block
  task automatic score(string phase, bit full_rate_phase, bit fill_phase);
    for (int unsigned index = 0; index < AGENTS; index++) begin
      string problem = "";
      int unsigned rate_floor;

      rate_floor = FULL_RATE[index] ? PHASE_CYCLES - RATE_SLACK : PHASE_CYCLES / 2 - RATE_SLACK;
      if (errors[index] != 0) problem = $sformatf("%0d errors", errors[index]);
      else if (pops[index] == 0) problem = "no transfers";
      else if (occupancy[index] != 0)
        problem = $sformatf("%0d words not drained", occupancy[index]);
      else if (full_rate_phase && pops[index] < rate_floor) begin
        problem = $sformatf("%0d transfers, expected at least %0d", pops[index], rate_floor);
      end else if (fill_phase && max_occupancy[index] != CAPACITY[index]) begin
        problem = $sformatf("peak occupancy %0d of %0d", max_occupancy[index], CAPACITY[index]);
      end

      if (problem == "") begin
        passed++;
        $display("  %s %s: passed, %0d in, %0d out, peak %0d", phase, NAMES[index], pushes[index],
                 pops[index], max_occupancy[index]);
      end else begin
        failed++;
        $display("  %s %s: FAILED, %s", phase, NAMES[index], problem);
      end
    end
  endtask

  // Score the RAM wrappers over the whole run
  task automatic score_rams();
    if (sp_errors == 0 && sp_checks > RAM_MIN_CHECKS && sp_write_checks > 0) begin
      passed++;
      $display("  sp_ram: passed, %0d reads checked, %0d on writes", sp_checks, sp_write_checks);
    end else begin
      failed++;
      $display("  sp_ram: FAILED, %0d errors, %0d reads checked, %0d on writes", sp_errors,
               sp_checks, sp_write_checks);
    end
    if (rf_errors == 0 && rf_checks > RAM_MIN_CHECKS && rf_collisions > 0) begin
      passed++;
      $display("  rf_1r1w: passed, %0d reads checked, %0d on the written address", rf_checks,
               rf_collisions);
    end else begin
      failed++;
      $display("  rf_1r1w: FAILED, %0d errors, %0d reads checked, %0d on the written address",
               rf_errors, rf_checks, rf_collisions);
    end
  endtask

  // Run traffic for one phase, then drain
  task automatic run_phase(string phase, int unsigned valid, int unsigned ready, bit reset_midway,
                           bit full_rate_phase, bit fill_phase);
    $display("phase %s: valid %0d percent, ready %0d percent, reset midway %0d", phase, valid,
             ready, reset_midway);
    @(negedge clk);
    valid_percent = valid;
    ready_percent = ready;
    produce = 1'b1;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;

    for (int unsigned step = 1; step < PHASE_CYCLES; step++) begin
      if (reset_midway && step == PHASE_CYCLES / 2) rst_n = 1'b0;
      if (reset_midway && step == PHASE_CYCLES / 2 + RESET_CYCLES) rst_n = 1'b1;
      @(negedge clk);
    end

    produce = 1'b0;
    ready_percent = 100;
    repeat (DRAIN_CYCLES) @(negedge clk);
    score(phase, full_rate_phase, fill_phase);
  endtask

  // Run all phases
  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("dof_common_tb: seed %0d", seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    clear = 1'b0;
    valid_percent = 100;
    ready_percent = 50;

    // Offer words during reset so the first cycle after it sees traffic
    rst_n = 1'b0;
    produce = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    run_phase("full_rate", 100, 100, 1'b0, 1'b1, 1'b0);
    run_phase("random", 50, 50, 1'b0, 1'b0, 1'b0);
    run_phase("slow_source", 20, 90, 1'b0, 1'b0, 1'b0);
    run_phase("slow_sink", 90, 20, 1'b0, 1'b0, 1'b1);
    run_phase("busy", 80, 70, 1'b0, 1'b0, 1'b0);
    run_phase("reset_in_traffic", 60, 60, 1'b1, 1'b0, 1'b0);
    score_rams();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
