// SOR cascade unit testbench

module dof_sor_tb;
  import dof_pkg::*;

  localparam int unsigned MAX_BEATS = TILE_W * TILE_H / LANES;
  localparam int unsigned MAX_CASES = 32;
  localparam int unsigned GRAD_BEAT_W = $bits(grad_beat_t);
  localparam int unsigned FLOW_BEAT_W = $bits(flow_beat_t);
  localparam int unsigned SOR_BEAT_W = $bits(sor_beat_t);
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned PASS_TIMEOUT = 400_000;
  localparam int unsigned IDLE_TIMEOUT = 64;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_REPORTS = 8;

  typedef enum int {
    STOP_NONE  = 0,
    STOP_ABORT = 1,
    STOP_RESET = 2
  } stop_e;

  typedef struct {
    string name;
    int level;
    int omega;
    int lambda_sq;
    int col_first;
    int col_last;
    int row_first;
    int row_last;
    int valid_percent;
    int ready_percent;
    stop_e stop_kind;
    int stop_at;
    longint sum3;
    longint sum7;
    int sat_any;
    int measure;
    longint meas_sum;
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
  end

  // Unit under test
  dof_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_pass_if pass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) grad (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(flow_beat_t)
  ) flow (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(sor_beat_t)
  ) sor_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dof_sor u_sor (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.sor),
      .pass (pass.sor),
      .grad (grad.dst),
      .flow (flow.dst),
      .out  (sor_out.src)
  );

  // Case data
  case_t cases[MAX_CASES];
  int case_count;
  logic [GRAD_BEAT_W-1:0] grad_memory[MAX_BEATS];
  logic [FLOW_BEAT_W-1:0] flow_memory[MAX_BEATS];
  logic [SOR_BEAT_W-1:0] out_memory[MAX_BEATS];
  int beats;
  int out_beats;
  int valid_percent;
  int ready_percent;
  logic driving;
  logic restart;

  // Drive the gradient stream
  int grad_index;

  always @(posedge clk) begin
    automatic int next_index = grad_index;
    if (grad.valid && grad.ready) begin
      next_index++;
    end
    if (restart) begin
      next_index = 0;
    end
    grad_index <= next_index;
    if (!rst_n || !driving || restart || next_index >= beats) begin
      grad.valid <= 1'b0;
    end else if (!grad.valid || grad.ready) begin
      grad.valid <= $urandom_range(99) < valid_percent;
      grad.data  <= grad_memory[next_index];
    end
  end

  // Drive the flow stream
  int flow_index;

  always @(posedge clk) begin
    automatic int next_index = flow_index;
    if (flow.valid && flow.ready) begin
      next_index++;
    end
    if (restart) begin
      next_index = 0;
    end
    flow_index <= next_index;
    if (!rst_n || !driving || restart || next_index >= beats) begin
      flow.valid <= 1'b0;
    end else if (!flow.valid || flow.ready) begin
      flow.valid <= $urandom_range(99) < valid_percent;
      flow.data  <= flow_memory[next_index];
    end
  end

  // Take and compare output beats
  int out_index;
  int mismatches;
  int reports;

  always @(posedge clk) begin
    automatic sor_beat_t seen;
    automatic sor_beat_t expected;
    if (!rst_n) begin
      sor_out.ready <= 1'b0;
    end else begin
      sor_out.ready <= $urandom_range(99) < ready_percent;
    end
    if (restart) begin
      out_index  <= 0;
      mismatches <= 0;
      reports    <= 0;
    end else if (rst_n && sor_out.valid && sor_out.ready) begin
      seen = sor_out.data;
      if (out_index >= out_beats) begin
        mismatches <= mismatches + 1;
        $display("sor_tb: beat %0d beyond the pass at row %0d col %0d", out_index, seen.row,
                 seen.col);
      end else begin
        expected = sor_beat_t'(out_memory[out_index]);
        if (seen != expected) begin
          mismatches <= mismatches + 1;
          if (reports < MAX_REPORTS) begin
            reports <= reports + 1;
            $display("sor_tb: beat %0d row %0d col %0d mismatch", out_index, expected.row,
                     expected.col);
            $display("  seen     f %h sat %b g %h row %0d col %0d eol %b eop %b", seen.f, seen.sat,
                     seen.g, seen.row, seen.col, seen.eol, seen.eop);
            $display("  expected f %h sat %b g %h row %0d col %0d eol %b eop %b", expected.f,
                     expected.sat, expected.g, expected.row, expected.col, expected.eol,
                     expected.eop);
          end
        end
      end
      out_index <= out_index + 1;
    end
  end

  // Record the pass results
  int sum_pulses;
  logic [SUM_W-1:0] seen_sum3;
  logic [SUM_W-1:0] seen_sum7;
  logic seen_sat_any;
  longint unsigned sum_cycle;

  always @(posedge clk) begin
    if (restart) begin
      sum_pulses <= 0;
    end else if (rst_n && pass.sum_valid) begin
      sum_pulses <= sum_pulses + 1;
      seen_sum3 <= pass.sum3;
      seen_sum7 <= pass.sum7;
      seen_sat_any <= pass.sat_any;
      sum_cycle <= cycle;
    end
  end

  // Record the measurement results
  int meas_pulses;
  logic [SUM_W-1:0] seen_meas_sum;
  longint unsigned meas_cycle;

  always @(posedge clk) begin
    if (restart) begin
      meas_pulses <= 0;
    end else if (rst_n && pass.meas_valid) begin
      meas_pulses <= meas_pulses + 1;
      seen_meas_sum <= pass.meas_sum;
      meas_cycle <= cycle;
    end
  end

  // Stop a run that hangs
  int passed;
  int failed;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("sor_tb: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Read the case list
  task automatic read_cases(input string folder);
    int file;
    int fields;
    int stop_kind;
    file = $fopen({folder, "/cases.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "sor_tb: cannot open %s/cases.txt", folder);
    end
    fields = $fscanf(file, "%d", case_count);
    for (int i = 0; i < case_count; i++) begin
      fields = $fscanf(
          file,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          cases[i].name,
          cases[i].level,
          cases[i].omega,
          cases[i].lambda_sq,
          cases[i].col_first,
          cases[i].col_last,
          cases[i].row_first,
          cases[i].row_last,
          cases[i].valid_percent,
          cases[i].ready_percent,
          stop_kind,
          cases[i].stop_at,
          cases[i].sum3,
          cases[i].sum7,
          cases[i].sat_any,
          cases[i].measure,
          cases[i].meas_sum
      );
      if (fields != 17) begin
        $fatal(1, "sor_tb: case %0d of %s/cases.txt is malformed", i, folder);
      end
      cases[i].stop_kind = stop_e'(stop_kind);
    end
    $fclose(file);
  endtask

  // Apply reset
  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // Wait for the unit to report idle
  task automatic wait_idle(output logic reached);
    reached = 1'b0;
    for (int i = 0; i < IDLE_TIMEOUT; i++) begin
      @(posedge clk);
      if (job_bus.sor_idle) begin
        reached = 1'b1;
        break;
      end
    end
  endtask

  // Run one case
  task automatic run_case(input string folder, input int index, output logic ok);
    case_t settings;
    string prefix;
    string kind;
    longint unsigned start_cycle;
    logic idle;
    @(posedge clk);
    #0.5 driving = 1'b0;
    settings = cases[index];
    prefix = $sformatf("%s/case%0d", folder, index);
    beats = (TILE_W >> settings.level) * (TILE_H >> settings.level) / LANES;
    $readmemh({prefix, "_grad.hex"}, grad_memory, 0, beats - 1);
    $readmemh({prefix, "_flow.hex"}, flow_memory, 0, beats - 1);
    if (settings.measure != 0) begin
      out_beats = 0;
    end else begin
      out_beats = beats;
      $readmemh({prefix, "_out.hex"}, out_memory, 0, beats - 1);
    end
    kind = "SOR pass";
    if (settings.measure != 0) begin
      kind = "measurement";
    end
    $display("sor_tb: case %0d %s, %s, %0dx%0d, omega code %0d, valid %0d%%, ready %0d%%", index,
             settings.name, kind, TILE_W >> settings.level, TILE_H >> settings.level,
             settings.omega, settings.valid_percent, settings.ready_percent);

    // Set up the pass
    @(posedge clk);
    #0.5;
    restart = 1'b1;
    driving = 1'b0;
    valid_percent = settings.valid_percent;
    ready_percent = settings.ready_percent;
    job_bus.par.lambda_sq = SQ_W'(settings.lambda_sq);
    pass.pass = '0;
    pass.pass.level = 2'(settings.level);
    pass.pass.kind = settings.measure != 0 ? PASS_MEASURE : PASS_FUSED;
    pass.pass.src = settings.measure != 0 ? SRC_PRIOR : SRC_ZERO;
    pass.pass.omega = omega_e'(settings.omega);
    pass.desc = '0;
    pass.desc.col_first[settings.level] = COL_W'(settings.col_first);
    pass.desc.col_last[settings.level] = COL_W'(settings.col_last);
    pass.desc.row_first[settings.level] = ROW_W'(settings.row_first);
    pass.desc.row_last[settings.level] = ROW_W'(settings.row_last);
    @(posedge clk);
    #0.5;
    restart = 1'b0;
    pass.start = 1'b1;
    start_cycle = cycle;
    @(posedge clk);
    #0.5;
    pass.start = 1'b0;
    driving = 1'b1;

    // Interrupt the pass
    if (settings.stop_kind != STOP_NONE) begin
      repeat (settings.stop_at) @(posedge clk);
      #0.5;
      driving = 1'b0;
      if (settings.stop_kind == STOP_ABORT) begin
        job_bus.abort = 1'b1;
        $display("sor_tb: abort after %0d cycles and %0d output beats", settings.stop_at,
                 out_index);
        wait_idle(idle);
        repeat (4) @(posedge clk);
        #0.5 job_bus.abort = 1'b0;
      end else begin
        $display("sor_tb: reset after %0d cycles and %0d output beats", settings.stop_at,
                 out_index);
        apply_reset();
        wait_idle(idle);
      end
      repeat (8) @(posedge clk);
      ok = idle && sum_pulses == 0 && meas_pulses == 0 && mismatches == 0 &&
          job_bus.sor_idle && !sor_out.valid;
      $display(
          "sor_tb: case %0d %s %s: idle %0b, sum pulses %0d, measurement pulses %0d, mismatches %0d",
          index, settings.name, ok ? "passed" : "failed", idle, sum_pulses, meas_pulses,
          mismatches);
      return;
    end

    // Wait for the sums or the measurement
    for (int i = 0; i < PASS_TIMEOUT && sum_pulses == 0 && meas_pulses == 0; i++) begin
      @(posedge clk);
    end
    repeat (16) @(posedge clk);
    wait_idle(idle);
    ok = 1'b1;
    if (sum_pulses != (settings.measure != 0 ? 0 : 1) ||
        meas_pulses != (settings.measure != 0 ? 1 : 0)) begin
      $display("sor_tb: %0d sum pulses and %0d measurement pulses", sum_pulses, meas_pulses);
      ok = 1'b0;
    end
    if (out_index != out_beats) begin
      $display("sor_tb: %0d output beats, expected %0d", out_index, out_beats);
      ok = 1'b0;
    end
    if (mismatches != 0) begin
      $display("sor_tb: %0d mismatching beats", mismatches);
      ok = 1'b0;
    end
    if (settings.measure != 0) begin
      if (longint'(seen_meas_sum) != settings.meas_sum) begin
        $display("sor_tb: prior residual sum %0d, expected %0d", seen_meas_sum, settings.meas_sum);
        ok = 1'b0;
      end
    end else if (longint'(seen_sum3) != settings.sum3 || longint'(seen_sum7) != settings.sum7 ||
        int'(seen_sat_any) != settings.sat_any) begin
      $display("sor_tb: sums %0d %0d sat %0d, expected %0d %0d sat %0d", seen_sum3, seen_sum7,
               seen_sat_any, settings.sum3, settings.sum7, settings.sat_any);
      ok = 1'b0;
    end
    if (!idle) begin
      $display("sor_tb: not idle after the pass");
      ok = 1'b0;
    end
    $display("sor_tb: case %0d %s %s, %0d cycles per pass at %0dx%0d", index, settings.name,
             ok ? "passed" : "failed",
             (settings.measure != 0 ? meas_cycle : sum_cycle) - start_cycle,
             TILE_W >> settings.level, TILE_H >> settings.level);
  endtask

  // Run every case
  initial begin
    string folder;
    int seed;
    logic ok;
    passed = 0;
    failed = 0;
    cycle = 0;
    restart = 1'b0;
    driving = 1'b0;
    beats = 0;
    out_beats = 0;
    valid_percent = 100;
    ready_percent = 100;
    job_bus.start = 1'b0;
    job_bus.abort = 1'b0;
    job_bus.job = '0;
    job_bus.par = '0;
    pass.start = 1'b0;
    pass.pass = '0;
    pass.desc = '0;
    if (!$value$plusargs("cases=%s", folder)) begin
      $fatal(1, "sor_tb: +cases=<folder> is required");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("sor_tb: seed %0d, cases from %s", seed, folder);
    read_cases(folder);
    apply_reset();
    for (int i = 0; i < case_count; i++) begin
      run_case(folder, i, ok);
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
