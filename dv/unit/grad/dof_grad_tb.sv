// Gradient filter unit testbench

module dof_grad_tb;
  import dof_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  dof_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(frame_beat_t)
  ) frame (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dof_grad dut (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.grad),
      .pass (pass.unit),
      .frame(frame.dst),
      .grad (grad.src)
  );

  int passed = 0;
  int failed = 0;
  int in_pct;
  int out_pct;
  int cycle = 0;
  string cases_dir;

  frame_beat_t stim[$];
  grad_beat_t expect_q[$];

  typedef struct {
    string name;
    int level;
    int k0;
    int k1;
    int ss;
    int st;
    int alpha;
    int lambda;
    int in_pct;
    int out_pct;
  } case_t;

  case_t cases[$];
  int abort_lengths[3] = '{1, 2, 5};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Read one case's stimulus
  task automatic load_stimulus(string path);
    int fd;
    int row, col;
    int samples[6];
    int bad[2];
    int flow[6];
    frame_beat_t beat;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    stim.delete();
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        row,
        col,
        samples[0],
        samples[1],
        samples[2],
        samples[3],
        samples[4],
        samples[5],
        bad[0],
        bad[1],
        flow[0],
        flow[1],
        flow[2],
        flow[3],
        flow[4],
        flow[5]
    ) == 16) begin
      beat = '0;
      beat.row = ROW_W'(row);
      beat.col = COL_W'(col);
      for (int lane = 0; lane < LANES; lane++) begin
        beat.prev[lane] = SAMPLE_W'(samples[lane]);
        beat.cur[lane] = SAMPLE_W'(samples[2+lane]);
        beat.next[lane] = SAMPLE_W'(samples[4+lane]);
        beat.bad[lane] = 3'(bad[lane]);
        beat.raw_bad[lane] = 3'(bad[lane]);
        beat.up[lane] = FLOW_W'(flow[lane]);
        beat.vp[lane] = FLOW_W'(flow[2+lane]);
        beat.xp[lane] = FLOW_W'(flow[4+lane]);
      end
      stim.push_back(beat);
    end
    $fclose(fd);
  endtask

  // Read one case's expected beats
  task automatic load_expected(string path);
    int fd;
    int v[24];
    grad_beat_t beat;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    expect_q.delete();
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10],
        v[11],
        v[12],
        v[13],
        v[14],
        v[15],
        v[16],
        v[17],
        v[18],
        v[19],
        v[20],
        v[21],
        v[22],
        v[23]
    ) == 24) begin
      beat = '0;
      beat.row = ROW_W'(v[0]);
      beat.col = COL_W'(v[1]);
      for (int lane = 0; lane < LANES; lane++) begin
        int base = 2 + 10 * lane;
        beat.g[lane].ix = GRAD_W'(v[base]);
        beat.g[lane].iy = GRAD_W'(v[base+1]);
        beat.g[lane].itp = GRAD_W'(v[base+2]);
        beat.g[lane].s1 = RECIP_W'(v[base+3]);
        beat.g[lane].e = EXP_W'(v[base+4]);
        beat.g[lane].w = v[base+5][0];
        beat.g[lane].flags = pix_flags_t'(v[base+6]);
        beat.prop[lane].u = FLOW_W'(v[base+7]);
        beat.prop[lane].v = FLOW_W'(v[base+8]);
        beat.prop[lane].x = FLOW_W'(v[base+9]);
      end
      beat.eol = v[22][0];
      beat.eop = v[23][0];
      expect_q.push_back(beat);
    end
    $fclose(fd);
  endtask

  // Drive the input stream with random gaps
  task automatic drive_input();
    int index = 0;
    frame.valid <= 1'b0;
    while (index < stim.size()) begin
      @(posedge clk);
      if (frame.valid && frame.ready) index++;
      if (index < stim.size() && ($urandom_range(
              99
          ) < in_pct || (frame.valid && !frame.ready))) begin
        frame.valid <= 1'b1;
        frame.data  <= stim[index];
      end else begin
        frame.valid <= 1'b0;
      end
    end
    frame.valid <= 1'b0;
  endtask

  // Compare every output beat
  task automatic check_output(output int mismatches);
    int index = 0;
    mismatches = 0;
    grad.ready <= 1'b0;
    while (index < expect_q.size()) begin
      @(posedge clk);
      if (grad.valid && grad.ready) begin
        if (grad.data !== expect_q[index]) begin
          mismatches++;
          if (mismatches <= 4) begin
            $display("  mismatch at beat %0d (row %0d col %0d)", index, expect_q[index].row,
                     expect_q[index].col);
            $display("    expected %h", expect_q[index]);
            $display("    seen     %h", grad.data);
          end
        end
        index++;
      end
      grad.ready <= ($urandom_range(99) < out_pct);
    end
    grad.ready <= 1'b0;
  endtask

  // Load a case and set its parameters
  task automatic set_case(case_t settings);
    load_stimulus({cases_dir, "/", settings.name, ".in"});
    load_expected({cases_dir, "/", settings.name, ".exp"});
    @(posedge clk);
    in_pct <= settings.in_pct;
    out_pct <= settings.out_pct;
    job.par.k0 <= 8'(settings.k0);
    job.par.k1 <= 8'(settings.k1);
    job.par.shift_s <= 4'(settings.ss);
    job.par.shift_t <= 4'(settings.st);
    job.par.alpha_sq <= SQ_W'(settings.alpha);
    job.par.lambda_sq <= SQ_W'(settings.lambda);
    pass.pass.level <= 2'(settings.level);
  endtask

  // Run one pass and compare every beat
  task automatic run_pass(case_t settings, string label);
    int mismatches;
    $display("grad case %s: level %0d", label, settings.level);
    set_case(settings);
    @(posedge clk);
    pass.start <= 1'b1;
    @(posedge clk);
    pass.start <= 1'b0;
    fork
      drive_input();
      check_output(mismatches);
    join
    if (mismatches == 0 && expect_q.size() == stim.size()) begin
      passed++;
      $display("grad case %s: PASS (%0d beats)", label, expect_q.size());
    end else begin
      failed++;
      $display("grad case %s: FAIL (%0d of %0d beats differ)", label, mismatches, expect_q.size());
    end
    repeat (20) @(posedge clk);
    if (grad.valid) begin
      failed++;
      $display("grad case %s: FAIL (extra output beat)", label);
    end
  endtask

  // Abort a pass whose output is stalled
  // The output is held back until the buffer holds beats and the input has stopped, then the
  // abort is raised for the given cycles with the input still offered. No beat may be offered from
  // the first abort cycle on, and the filter must report idle from the second one.
  task automatic abort_pass(case_t settings, int abort_cycles);
    int errors = 0;
    logic taken;
    string label;
    label = $sformatf("abort_%0d_%s", abort_cycles, settings.name);
    $display("grad case %s: level %0d, abort for %0d cycles", label, settings.level, abort_cycles);
    set_case(settings);
    @(posedge clk);
    pass.start  <= 1'b1;
    grad.ready  <= 1'b0;
    frame.valid <= 1'b0;
    @(posedge clk);
    pass.start <= 1'b0;

    // Feed the pass with the output held until the input stalls
    for (int index = 0, stalled = 0; stalled < 200 && index < stim.size();) begin
      frame.valid <= 1'b1;
      frame.data  <= stim[index];
      @(negedge clk);
      taken   = frame.ready;
      stalled = taken ? 0 : stalled + 1;
      @(posedge clk);
      if (taken) index++;
    end
    @(negedge clk);
    if (!grad.valid || job.grad_idle) begin
      errors++;
      $display("  no stalled output before the abort (valid %0b idle %0b)", grad.valid,
               job.grad_idle);
    end

    // Raise the abort with input still offered
    job.abort = 1'b1;
    #0.1;
    if (grad.valid) begin
      errors++;
      $display("  beat offered in the first abort cycle");
    end
    for (int cycle_index = 1; cycle_index < abort_cycles; cycle_index++) begin
      @(negedge clk);
      if (grad.valid || !job.grad_idle) begin
        errors++;
        $display("  abort cycle %0d: valid %0b idle %0b", cycle_index, grad.valid, job.grad_idle);
      end
    end
    @(negedge clk);
    job.abort   = 1'b0;
    frame.valid = 1'b0;

    // Watch the gap before the next job
    for (int cycle_index = 0; cycle_index < 40; cycle_index++) begin
      grad.ready = ($urandom_range(99) < 50);
      #0.1;
      if (grad.valid || !job.grad_idle) begin
        errors++;
        if (errors < 5) begin
          $display("  %0d cycles after the abort: valid %0b idle %0b", cycle_index, grad.valid,
                   job.grad_idle);
        end
      end
      @(negedge clk);
    end
    grad.ready = 1'b0;
    if (errors == 0) begin
      passed++;
      $display("grad case %s: PASS", label);
    end else begin
      failed++;
      $display("grad case %s: FAIL (%0d errors)", label, errors);
    end
  endtask

  initial begin
    int fd;
    case_t settings;
    if (!$value$plusargs("cases=%s", cases_dir)) $fatal(1, "+cases=<folder> is required");
    job.start = 1'b0;
    job.abort = 1'b0;
    job.job = '0;
    job.par = '0;
    pass.start = 1'b0;
    pass.pass = '0;
    pass.desc = '0;
    frame.valid = 1'b0;
    frame.data = '0;
    grad.ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fd = $fopen({cases_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the case list");
    while ($fscanf(
        fd,
        "%s %d %h %h %h %h %h %h %d %d",
        settings.name,
        settings.level,
        settings.k0,
        settings.k1,
        settings.ss,
        settings.st,
        settings.alpha,
        settings.lambda,
        settings.in_pct,
        settings.out_pct
    ) == 10) begin
      cases.push_back(settings);
    end
    $fclose(fd);
    if (cases.size() < 3) $fatal(1, "the case list holds %0d cases", cases.size());

    // Run every case
    foreach (cases[i]) begin
      run_pass(cases[i], cases[i].name);
    end

    // Abort a stalled pass and check the next one
    foreach (abort_lengths[i]) begin
      abort_pass(cases[i], abort_lengths[i]);
      run_pass(cases[(i+1)%3], {"after_abort_", cases[(i+1)%3].name});
    end

    if (passed + failed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
