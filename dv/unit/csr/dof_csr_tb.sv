// Register block testbench

module dof_csr_tb;
  import dof_pkg::*;

  // Register offsets
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_STATUS = 12'h004;
  localparam logic [11:0] A_PROGRESS = 12'h008;
  localparam logic [11:0] A_DONE_COUNT = 12'h00C;
  localparam logic [11:0] A_LAST_STATUS = 12'h010;
  localparam logic [11:0] A_LAST_CYCLES = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] A_ERRLOG_COUNT = 12'h020;
  localparam logic [11:0] A_ERRLOG_HEAD = 12'h024;
  localparam logic [11:0] A_ERRLOG_POP = 12'h028;
  localparam logic [11:0] A_ABORT = 12'h02C;
  localparam logic [11:0] A_QUEUE_FLUSH = 12'h030;
  localparam logic [11:0] A_CTX_INVALIDATE = 12'h034;
  localparam logic [11:0] A_CTX0 = 12'h080;
  localparam logic [11:0] A_JOB_BASE = 12'h040;
  localparam logic [11:0] A_JOB_CTRL = 12'h078;
  localparam logic [11:0] A_JOB_PUSH = 12'h07C;
  localparam logic [11:0] A_SET0 = 12'h100;
  localparam logic [11:0] A_SET1 = 12'h180;
  localparam logic [11:0] A_SET2 = 12'h200;
  localparam logic [11:0] A_SET3 = 12'h280;

  // Context register offsets within a context
  localparam logic [11:0] C_STATE = 12'h00;
  localparam logic [11:0] C_UPDATES = 12'h04;
  localparam logic [11:0] C_BASE_LO = 12'h08;
  localparam logic [11:0] C_BASE_HI = 12'h0C;
  localparam logic [11:0] C_SIZE = 12'h10;
  localparam logic [11:0] C_STRIDE = 12'h14;

  // Job start timing: the decision cycle and the hand-over to the units after the start cycle
  localparam int DECISION_LAG = 10;
  localparam int HANDOVER_LAG = DECISION_LAG + 1;

  // Cycles to wait after a push to an idle block until the job is with the units
  localparam int HANDOVER_WAIT = 14;

  // Parameter register offsets within a set
  localparam logic [11:0] P_FRAME_SIZE = 12'h00;
  localparam logic [11:0] P_FORMAT = 12'h04;
  localparam logic [11:0] P_FRAME_STRIDE = 12'h08;
  localparam logic [11:0] P_MASK_STRIDE = 12'h0C;
  localparam logic [11:0] P_FLOW_STRIDE = 12'h10;
  localparam logic [11:0] P_PASSES = 12'h14;
  localparam logic [11:0] P_ALPHA_SQ = 12'h1C;
  localparam logic [11:0] P_STOP_THRESH = 12'h24;
  localparam logic [11:0] P_DIV_THRESH = 12'h28;
  localparam logic [11:0] P_REJECT_THRESH = 12'h2C;
  localparam logic [11:0] P_GRAD = 12'h30;
  localparam logic [11:0] P_WTIMEOUT = 12'h40;
  localparam logic [11:0] P_FB_ALPHA = 12'h44;
  localparam logic [11:0] P_FB_BETA = 12'h48;
  localparam logic [11:0] P_FB_CONF_CAP = 12'h4C;

  // Register map of the specification: offset, reset value, implemented bits
  localparam int PAR_COUNT = 20;
  localparam logic [31:0] PAR_RESET[PAR_COUNT] = '{
      32'h0,
      32'h30,
      32'h0,
      32'h0,
      32'h0,
      32'h422,
      32'h3,
      32'h10000,
      32'h10000,
      32'h0,
      32'h0,
      32'h0,
      32'h0033_0102,
      32'h0,
      32'h0008,
      32'h5,
      32'h0,
      32'h028F,
      32'h0008,
      32'h0
  };
  localparam logic [31:0] PAR_BITS[PAR_COUNT] = '{
      32'h1FFF_1FFF,
      32'h31,
      32'hFF_FFFF,
      32'hFF_FFFF,
      32'hFF_FFFF,
      32'hFFF,
      32'h13,
      32'hFF_FFFF,
      32'hFF_FFFF,
      32'hFFFF,
      32'hFFFF,
      32'hFFFF,
      32'hFF_FFFF,
      32'h0FFF_00FF,
      32'h0F0F,
      32'hF,
      32'hFFFF_FFFF,
      32'hFFFF,
      32'hFFFF,
      32'hFF
  };

  localparam logic [11:0] UNMAPPED[16] = '{
      12'h038,
      12'h03C,
      12'h098,
      12'h09C,
      12'h0B8,
      12'h0FC,
      12'h150,
      12'h154,
      12'h17C,
      12'h1D0,
      12'h1FC,
      12'h250,
      12'h2FC,
      12'h300,
      12'h7FC,
      12'hFFC
  };

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Register port
  logic        awvalid = 1'b0;
  logic        awready;
  logic [11:0] awaddr = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [31:0] wdata = '0;
  logic [ 3:0] wstrb = '0;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [ 1:0] bresp;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [11:0] araddr = '0;
  logic        rvalid;
  logic        rready = 1'b0;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  // Unit stand-ins
  logic        units_idle = 1'b1;
  logic        writes_done = 1'b0;
  logic [ 4:0] prog_tx = '0;
  logic [ 4:0] prog_ty = '0;
  logic [ 1:0] prog_level = '0;
  logic [ 3:0] prog_pass = '0;

  dof_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) tile_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) wdma_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) check_event (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign job_bus.rdma_idle = units_idle;
  assign job_bus.tile_idle = units_idle;
  assign job_bus.tmem_idle = units_idle;
  assign job_bus.pyr_idle = units_idle;
  assign job_bus.warp_idle = units_idle;
  assign job_bus.grad_idle = units_idle;
  assign job_bus.lvl_idle = units_idle;
  assign job_bus.sor_idle = units_idle;
  assign job_bus.out_idle = units_idle;
  assign job_bus.wdma_idle = units_idle;
  assign job_bus.writes_done = writes_done;
  assign job_bus.prog_tx = prog_tx;
  assign job_bus.prog_ty = prog_ty;
  assign job_bus.prog_level = prog_level;
  assign job_bus.prog_pass = prog_pass;

  initial begin
    tile_event.valid  = 1'b0;
    tile_event.data   = '0;
    wdma_event.valid  = 1'b0;
    wdma_event.data   = '0;
    check_event.valid = 1'b0;
    check_event.data  = '0;
  end

  dof_csr u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .job           (job_bus.csr),
      .tile_event    (tile_event.dst),
      .wdma_event    (wdma_event.dst),
      .check_event   (check_event.dst),
      .irq           (irq)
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

  function automatic void check_eq(input logic [31:0] seen, input logic [31:0] expected,
                                   input string what);
    check(seen === expected, $sformatf("%s: read %08h, expected %08h", what, seen, expected));
  endfunction

  // Watch job starts
  int start_count = 0;
  int unsigned start_cycle = 0;
  job_t started_job;
  params_t started_par;

  bit started_abort;

  always @(negedge clk) begin
    if (rst_n && job_bus.start) begin
      start_count++;
      start_cycle   = cycle;
      started_job   = job_bus.job;
      started_par   = job_bus.par;
      started_abort = job_bus.abort;
    end
  end

  // Watch event handshakes
  int unsigned tile_take_cycle = 0;
  int unsigned check_take_cycle = 0;
  int unsigned wdma_take_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && tile_event.valid && tile_event.ready) begin
      tile_take_cycle <= cycle;
    end
    if (rst_n && check_event.valid && check_event.ready) begin
      check_take_cycle <= cycle;
    end
    if (rst_n && wdma_event.valid && wdma_event.ready) begin
      wdma_take_cycle <= cycle;
    end
  end

  // Stand in for the units of one job
  // With model_units set, the units turn busy in the cycle after the start of the job tagged
  // model_tag and idle again UNIT_ABORT_LAG cycles after they first see abort.
  localparam int unsigned UNIT_ABORT_LAG = 10;
  bit model_units = 1'b0;
  logic [15:0] model_tag = '0;
  bit unit_start_seen = 1'b0;
  bit unit_abort_seen = 1'b0;
  int unsigned unit_abort_cycle = 0;

  always @(negedge clk) begin
    if (model_units && rst_n) begin
      if (unit_start_seen) begin
        units_idle = 1'b0;
      end
      unit_start_seen = job_bus.start && job_bus.job.tag == model_tag;
      if (job_bus.abort && !unit_abort_seen) begin
        unit_abort_seen  = 1'b1;
        unit_abort_cycle = cycle;
      end
      if (unit_abort_seen && cycle == unit_abort_cycle + UNIT_ABORT_LAG) begin
        units_idle = 1'b1;
      end
      if (!job_bus.abort) begin
        unit_abort_seen = 1'b0;
      end
    end
  end

  // Check what one reset edge leaves on the register port
  // The top level holds the port low during reset, so the unit only has to clear its
  // responses and interrupt and be ready for the first cycle after reset.
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    reset_edge_seen <= !rst_n;
  end

  always @(negedge clk) begin
    if (reset_edge_seen) begin
      check(!bvalid && !rvalid && !irq, "response or irq high after a reset edge");
      check(awready && wready && arready, "register port not ready after a reset edge");
    end
  end

  // Drive cycles
  task automatic next_cycle(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // Wait for the register write to take effect
  // Returns just after the negedge of the cycle in which the register block applies the write,
  // so the caller can sample what else happens in that cycle.
  task automatic wait_write_applied();
    #1;
    while (!u_dut.write_valid) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    writes_done = 1'b0;
    tile_event.valid = 1'b0;
    wdma_event.valid = 1'b0;
    check_event.valid = 1'b0;
    next_cycle(length);
    rst_n = 1'b1;
  endtask

  // AXI4-Lite write with independent address and data delays
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, input int aw_delay = 0,
                            input int w_delay = 0, input int b_delay = 0);
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_take;
    bit w_take;
    int count = 0;
    while (!(aw_done && w_done)) begin
      awvalid = !aw_done && count >= aw_delay;
      awaddr  = addr;
      wvalid  = !w_done && count >= w_delay;
      wdata   = data;
      wstrb   = strb;
      #1;
      aw_take = awvalid && awready;
      w_take  = wvalid && wready;
      next_cycle();
      aw_done |= aw_take;
      w_done |= w_take;
      count++;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    next_cycle(b_delay);
    bready = 1'b1;
    #1;
    while (!bvalid) begin
      next_cycle();
      #1;
    end
    resp = bresp;
    next_cycle();
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, input int r_delay = 0);
    bit ar_take = 0;
    while (!ar_take) begin
      arvalid = 1'b1;
      araddr  = addr;
      #1;
      ar_take = arready;
      next_cycle();
    end
    arvalid = 1'b0;
    next_cycle(r_delay);
    rready = 1'b1;
    #1;
    while (!rvalid) begin
      next_cycle();
      #1;
    end
    data = rdata;
    resp = rresp;
    next_cycle();
    rready = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [1:0] expected = OKAY, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    check(resp === expected, $sformatf("write %03h: resp %0d, expected %0d", addr, resp, expected));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp === OKAY, $sformatf("read %03h: resp %0d", addr, resp));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, expected, what);
  endtask

  task automatic rd_check_mask(input logic [11:0] addr, input logic [31:0] expected,
                               input logic [31:0] mask, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data & mask, expected, what);
  endtask

  // Pulse completion of the running job's writes
  task automatic pulse_writes_done();
    writes_done = 1'b1;
    next_cycle();
    writes_done = 1'b0;
  endtask

  // Send one error event and wait for its handshake
  task automatic send_tile_event(input err_code_e code, input logic [4:0] tx, input logic [4:0] ty);
    tile_event.valid = 1'b1;
    tile_event.data  = '{code: code, tx: tx, ty: ty};
    #1;
    while (!tile_event.ready) begin
      next_cycle();
      #1;
    end
    next_cycle();
    tile_event.valid = 1'b0;
  endtask

  task automatic send_wdma_event(input err_code_e code, input logic [4:0] tx, input logic [4:0] ty);
    wdma_event.valid = 1'b1;
    wdma_event.data  = '{code: code, tx: tx, ty: ty};
    #1;
    while (!wdma_event.ready) begin
      next_cycle();
      #1;
    end
    next_cycle();
    wdma_event.valid = 1'b0;
  endtask

  task automatic send_check_event(input logic [4:0] tx, input logic [4:0] ty);
    check_event.valid = 1'b1;
    check_event.data  = '{code: ERR_CHECK_READ, tx: tx, ty: ty};
    #1;
    while (!check_event.ready) begin
      next_cycle();
      #1;
    end
    next_cycle();
    check_event.valid = 1'b0;
  endtask

  function automatic logic [11:0] set_base(input int set);
    return 12'h100 + 12'(set * 'h80);
  endfunction

  function automatic logic [11:0] ctx_base(input int camera);
    return A_CTX0 + 12'(camera * 'h20);
  endfunction

  // Program a legal one-level set: 1920x1080, 8-bit
  task automatic program_set(input int set, input logic [12:0] width = 13'd1920,
                             input logic [12:0] height = 13'd1080);
    logic [11:0] base;
    base = set_base(set);
    wr(base + P_FRAME_SIZE, {3'd0, height, 3'd0, width});
    wr(base + P_FORMAT, 32'h10);
    wr(base + P_FRAME_STRIDE, 32'(width));
    wr(base + P_MASK_STRIDE, 32'((width + 7) / 8));
    wr(base + P_FLOW_STRIDE, ((32'(width) * 8 + 15) / 16) * 16);
  endtask

  // Stage a job descriptor
  task automatic stage_job(input logic [15:0] tag, input int set, input bit prior_en = 0,
                           input bit mask_en = 0, input bit stats_en = 0);
    wr(A_JOB_BASE + 12'h00, 32'h1000_0000 + 32'(tag));
    wr(A_JOB_BASE + 12'h04, 32'h01);
    wr(A_JOB_BASE + 12'h28, 32'h4000_0000);
    wr(A_JOB_BASE + 12'h2C, 32'h02);
    wr(A_JOB_BASE + 12'h30, 32'h5000_0000);
    wr(A_JOB_CTRL, {10'd0, set[1], 1'b0, stats_en, mask_en, prior_en, set[0], tag});
  endtask

  task automatic push_job(input logic [15:0] tag, input int set, input logic [1:0] expected = OKAY);
    logic [31:0] data;
    rd(A_JOB_CTRL, data);
    data[21] = set[1];
    wr(A_JOB_CTRL, {data[31:17], set[0], tag});
    wr(A_JOB_PUSH, 32'h0, expected);
  endtask

  // Pop every log entry into a list
  task automatic drain_log(output logic [31:0] entries[$]);
    logic [31:0] count;
    logic [31:0] head;
    entries.delete();
    rd(A_ERRLOG_COUNT, count);
    repeat (int'(count[4:0])) begin
      rd(A_ERRLOG_HEAD, head);
      entries.push_back(head);
      wr(A_ERRLOG_POP, 32'h0);
    end
  endtask

  function automatic logic [31:0] log_word(input int code, input int tx, input int ty,
                                           input int tag);
    return {16'(tag), 2'd0, 5'(ty), 5'(tx), 4'(code)};
  endfunction

  task automatic wait_start(input int count_before, input string what);
    int limit = 50;
    while (start_count == count_before && limit > 0) begin
      next_cycle();
      limit--;
    end
    check(start_count == count_before + 1, $sformatf("%s: job started", what));
  endtask

  // Wait for a start and check which queued job it took
  task automatic expect_job(input int count_before, input logic [15:0] tag, input string what);
    wait_start(count_before, what);
    check(started_job.tag == tag && started_job.prev_base == 40'h01_1000_0000 + 40'(tag), $sformatf(
          "%s: tag %04h started, expected %04h", what, started_job.tag, tag));
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("test: reset values");
    rd_check(A_ID, 32'h444F_4602, "ID");
    rd_check(A_STATUS, 32'h0, "STATUS");
    rd_check(A_PROGRESS, 32'h0, "PROGRESS");
    rd_check(A_DONE_COUNT, 32'h0, "DONE_COUNT");
    rd_check(A_LAST_STATUS, 32'h0, "LAST_STATUS");
    rd_check(A_LAST_CYCLES, 32'h0, "LAST_CYCLES");
    rd_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    rd_check(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    rd_check(A_ERRLOG_COUNT, 32'h0, "ERRLOG_COUNT");
    rd_check(A_ERRLOG_HEAD, 32'h0, "ERRLOG_HEAD");
    rd_check(A_ERRLOG_POP, 32'h0, "ERRLOG_POP reads zero");
    rd_check(A_ABORT, 32'h0, "ABORT reads zero");
    rd_check(A_QUEUE_FLUSH, 32'h0, "QUEUE_FLUSH reads zero");
    rd_check(A_CTX_INVALIDATE, 32'h0, "CTX_INVALIDATE reads zero");
    for (int index = 0; index < 16; index++) begin
      rd_check(A_JOB_BASE + 12'(4 * index), 32'h0, $sformatf("job register %03h", 64 + 4 * index));
    end
    for (int set = 0; set < 4; set++) begin
      for (int index = 0; index < PAR_COUNT; index++) begin
        rd_check(set_base(set) + 12'(4 * index), PAR_RESET[index], $sformatf(
                 "set %0d register %02h", set, 4 * index));
      end
    end
    foreach (UNMAPPED[index]) begin
      axil_read(UNMAPPED[index], data, resp);
      check(resp === SLVERR && data === 32'h0, $sformatf(
            "read of unmapped %03h: resp %0d data %08h", UNMAPPED[index], resp, data));
    end
  endtask

  // Write and read back every read-write register
  task automatic test_read_write();
    logic [31:0] pattern;
    logic [31:0] data;
    logic [31:0] mask;
    $display("test: write and read back");
    for (int set = 0; set < 4; set++) begin
      for (int index = 0; index < PAR_COUNT; index++) begin
        logic [11:0] addr;
        addr = set_base(set) + 12'(4 * index);
        wr(addr, 32'hFFFF_FFFF);
        rd_check(addr, PAR_BITS[index], $sformatf("set %0d reg %02h all ones", set, 4 * index));
        wr(addr, 32'h0);
        rd_check(addr, 32'h0, $sformatf("set %0d reg %02h zero", set, 4 * index));
        pattern = $urandom();
        wr(addr, pattern);
        rd_check(addr, pattern & PAR_BITS[index], $sformatf(
                 "set %0d reg %02h pattern", set, 4 * index));
        wr(addr, PAR_RESET[index]);
      end
    end
    for (int index = 0; index < 15; index++) begin
      logic [11:0] addr;
      addr = A_JOB_BASE + 12'(4 * index);
      mask = (index == 14) ? 32'h03FF_FFFF : (index % 2 == 1) ? 32'h0000_00FF : 32'hFFFF_FFFF;
      wr(addr, 32'hFFFF_FFFF);
      rd_check(addr, mask, $sformatf("job reg %03h all ones", addr));
      pattern = $urandom();
      wr(addr, pattern);
      rd_check(addr, pattern & mask, $sformatf("job reg %03h pattern", addr));
      wr(addr, 32'h0);
    end
    wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd_check(A_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE all ones");
    wr(A_IRQ_ENABLE, 32'h0);

    // Apply byte strobes
    wr(A_JOB_BASE, 32'h0);
    wr(A_JOB_BASE, 32'hAABB_CCDD, OKAY, 4'b0101);
    rd_check(A_JOB_BASE, 32'h00BB_00DD, "byte strobes 0101");
    wr(A_JOB_BASE, 32'h1122_3344, OKAY, 4'b1000);
    rd_check(A_JOB_BASE, 32'h11BB_00DD, "byte strobe 1000");
    wr(A_JOB_BASE, 32'h0, OKAY, 4'b0000);
    rd_check(A_JOB_BASE, 32'h11BB_00DD, "no strobes");
    wr(A_SET0 + P_GRAD, 32'h00FF_FFFF, OKAY, 4'b0010);
    rd_check(A_SET0 + P_GRAD, 32'h0033_FF02, "parameter byte strobe");
    wr(A_SET0 + P_GRAD, 32'h0033_0102);

    // Ignore the low address bits
    wr(A_JOB_BASE + 12'h3, 32'h1234_5678);
    rd_check(A_JOB_BASE + 12'h2, 32'h1234_5678, "low address bits ignored");
    wr(A_JOB_BASE, 32'h0);

    // Leave read-only registers unchanged
    wr(A_ID, 32'h0);
    rd_check(A_ID, 32'h444F_4602, "ID after write");
    wr(A_DONE_COUNT, 32'hFFFF);
    rd_check(A_DONE_COUNT, 32'h0, "DONE_COUNT after write");

    // Refuse unmapped writes without side effects
    foreach (UNMAPPED[index]) begin
      wr(UNMAPPED[index], 32'hFFFF_FFFF, SLVERR);
    end
    rd_check(A_QUEUE_FLUSH, 32'h0, "no effect of unmapped writes");
    rd_check(A_SET0 + 12'h40, 32'h0, "WTIMEOUT untouched by unmapped writes");
    rd_check(A_IRQ_STATUS, 32'h0, "no interrupt from unmapped writes");
  endtask

  // Handshake orders and read-write overlap
  task automatic test_handshakes();
    logic [ 1:0] resp;
    logic [31:0] data;
    $display("test: channel orders");
    axil_write(A_JOB_BASE + 12'h8, 32'hCAFE_0001, 4'hF, resp, 3, 0, 2);
    check(resp === OKAY, "write with data first");
    rd_check(A_JOB_BASE + 12'h8, 32'hCAFE_0001, "data-first write applied");
    axil_write(A_JOB_BASE + 12'h8, 32'hCAFE_0002, 4'hF, resp, 0, 4, 0);
    check(resp === OKAY, "write with address first");
    rd_check(A_JOB_BASE + 12'h8, 32'hCAFE_0002, "address-first write applied");
    axil_read(A_JOB_BASE + 12'h8, data, resp, 3);
    check(resp === OKAY && data === 32'hCAFE_0002, "read with delayed rready");

    // Accept a read and a write of one register in the same cycle
    fork
      axil_write(A_JOB_BASE + 12'h8, 32'hCAFE_0003, 4'hF, resp);
      axil_read(A_JOB_BASE + 12'h8, data, resp);
    join
    check_eq(data, 32'hCAFE_0002, "same-cycle read returns the old value");
    rd_check(A_JOB_BASE + 12'h8, 32'hCAFE_0003, "same-cycle write applied");
    wr(A_JOB_BASE + 12'h8, 32'h0);
  endtask

  // Queue push, full and duplicate tags
  task automatic test_queue();
    logic [31:0] entries[$];
    $display("test: queue push, full, duplicate");
    program_set(0);
    stage_job(16'h0100, 0);
    push_job(16'h0100, 0);
    wait_start(0, "first job");
    rd_check(A_STATUS, {16'h0100, 7'd0, 5'd0, 4'b0001}, "STATUS running, queue empty");
    for (int index = 1; index <= 16; index++) begin
      push_job(16'h0100 + 16'(index), 0);
    end
    rd_check(A_STATUS, {16'h0100, 7'd0, 5'd16, 4'b0001}, "STATUS queue full");
    push_job(16'h0200, 0, SLVERR);
    push_job(16'h0105, 0, SLVERR);
    rd_check_mask(A_STATUS, {7'd0, 5'd16, 4'b0101}, 32'h0000_FFFF, "STATUS after refusals");
    pulse_writes_done();
    next_cycle(2);
    rd_check(A_STATUS, {16'h0101, 7'd0, 5'd15, 4'b0101}, "next job running");
    push_job(16'h0101, 0, SLVERR);
    push_job(16'h0108, 0, SLVERR);
    push_job(16'h0100, 0);
    rd_check_mask(A_STATUS, {7'd0, 5'd16, 4'b0101}, 32'h0000_FFFF, "completed tag reused");
    drain_log(entries);
    check(entries.size() == 4, $sformatf("queue log entries %0d, expected 4", entries.size()));

    if (entries.size() == 4) begin
      check_eq(entries[0], log_word(4, 0, 0, 16'h0200), "log full push");
      check_eq(entries[1], log_word(4, 0, 0, 16'h0105), "log full wins over duplicate");
      check_eq(entries[2], log_word(6, 0, 0, 16'h0101), "log duplicate of running");
      check_eq(entries[3], log_word(6, 0, 0, 16'h0108), "log duplicate of queued");
    end

    // Push to a full queue in the cycle a job starts
    begin
      int coincided = 0;
      int filler = 0;
      for (int offset = 0; offset < 5; offset++) begin
        logic [31:0] status;
        logic [1:0] resp;
        bit same_cycle;
        rd(A_STATUS, status);
        while (status[8:4] != 5'd16) begin
          push_job(16'h0400 + 16'(filler), 0);
          filler++;
          rd(A_STATUS, status);
        end
        wr(A_JOB_CTRL, {16'd0, 16'h0500 + 16'(offset)});
        same_cycle = 0;
        fork
          axil_write(A_JOB_PUSH, 32'h0, 4'hF, resp);
          begin
            next_cycle(offset);
            pulse_writes_done();
          end
          begin
            wait_write_applied();
            same_cycle = u_dut.queue_pop;
          end
        join
        if (same_cycle) begin
          coincided++;
          check(resp === SLVERR, "push to a full queue refused in a job-start cycle");
        end
        next_cycle(4);
      end
      check(coincided > 0, "a push met a job start in one cycle");
      drain_log(entries);
    end
  endtask

  // Start copies the job and its set, legality per rule
  task automatic run_one_job(input logic [15:0] tag, input bit expect_start, input string what);
    int count_before;
    logic [31:0] last;
    count_before = start_count;
    push_job(tag, 0);
    next_cycle(HANDOVER_WAIT);
    check(start_count == count_before + (expect_start ? 1 : 0), $sformatf("%s: start pulses", what
          ));
    if (expect_start) begin
      pulse_writes_done();
      next_cycle(2);
    end
    rd(A_LAST_STATUS, last);
    check_eq(last, {tag, 16'(expect_start ? 6'h01 : 6'h21)}, $sformatf("%s: LAST_STATUS", what));
  endtask

  task automatic test_legality();
    logic [31:0] entries[$];
    logic [31:0] data;
    int legal_count;
    int illegal_count;
    logic [15:0] tag;
    $display("test: legality");
    program_set(0);
    stage_job(16'h0300, 0);
    tag = 16'h0300;
    legal_count = 0;
    illegal_count = 0;

    // Check each rule at its boundary
    for (int rule = 0; rule < 29; rule++) begin
      bit legal;
      program_set(0);
      wr(A_SET0 + P_PASSES, 32'h422);
      wr(A_SET0 + P_ALPHA_SQ, 32'h10000);
      wr(A_SET0 + P_GRAD, 32'h0033_0102);
      wr(A_JOB_CTRL, {12'd0, 4'b0000, tag});
      wr(A_JOB_BASE + 12'h28, 32'h4000_0000);
      legal = 1'b1;
      case (rule)
        0: program_set(0, 13'd32, 13'd32);
        1: begin
          program_set(0, 13'd31, 13'd64);
          legal = 1'b0;
        end
        2: begin
          program_set(0, 13'd64, 13'd31);
          legal = 1'b0;
        end
        3: program_set(0, 13'd4096, 13'd4096);
        4: begin
          program_set(0, 13'd4097, 13'd64);
          legal = 1'b0;
        end
        5: begin
          program_set(0, 13'd64, 13'd4097);
          legal = 1'b0;
        end
        6: begin
          wr(A_SET0 + P_FORMAT, 32'h00);
          legal = 1'b0;
        end
        7: wr(A_SET0 + P_FORMAT, 32'h30);
        8: begin
          wr(A_SET0 + P_FORMAT, 32'h10);
          wr(A_SET0 + P_PASSES, 32'h420);
          legal = 1'b0;
        end
        9: begin
          wr(A_SET0 + P_FORMAT, 32'h20);
          wr(A_SET0 + P_PASSES, 32'h402);
          legal = 1'b0;
        end
        10: begin
          wr(A_SET0 + P_FORMAT, 32'h20);
          wr(A_SET0 + P_PASSES, 32'h022);
        end
        11: begin
          wr(A_SET0 + P_FORMAT, 32'h30);
          wr(A_SET0 + P_PASSES, 32'h022);
          legal = 1'b0;
        end
        12: begin
          wr(A_SET0 + P_FRAME_STRIDE, 32'd1919);
          legal = 1'b0;
        end
        13: begin
          wr(A_SET0 + P_FORMAT, 32'h11);
          wr(A_SET0 + P_FRAME_STRIDE, 32'd3839);
          legal = 1'b0;
        end
        14: begin
          wr(A_SET0 + P_FORMAT, 32'h11);
          wr(A_SET0 + P_FRAME_STRIDE, 32'd3840);
        end
        15: begin
          program_set(0, 13'd1921, 13'd64);
          wr(A_SET0 + P_MASK_STRIDE, 32'd240);
          wr(A_SET0 + P_FLOW_STRIDE, 32'd15376);
          wr(A_JOB_CTRL, {12'd0, 4'b0100, tag});
          legal = 1'b0;
        end
        16: begin
          program_set(0, 13'd1921, 13'd64);
          wr(A_SET0 + P_MASK_STRIDE, 32'd240);
          wr(A_SET0 + P_FLOW_STRIDE, 32'd15376);
        end
        17: begin
          wr(A_SET0 + P_FLOW_STRIDE, 32'd15368);
          legal = 1'b0;
        end
        18: begin
          wr(A_SET0 + P_FLOW_STRIDE, 32'd15344);
          legal = 1'b0;
        end
        19: begin
          wr(A_JOB_BASE + 12'h28, 32'h4000_0008);
          legal = 1'b0;
        end
        20: begin
          wr(A_JOB_BASE + 12'h30, 32'h5000_0004);
          wr(A_JOB_CTRL, {12'd0, 4'b1000, tag});
          legal = 1'b0;
        end
        21: begin
          wr(A_JOB_BASE + 12'h18, 32'h6000_0002);
          wr(A_JOB_CTRL, {12'd0, 4'b0010, tag});
          legal = 1'b0;
        end
        22: begin
          wr(A_SET0 + P_ALPHA_SQ, 32'h0);
          legal = 1'b0;
        end
        23: begin
          wr(A_SET0 + P_GRAD, 32'h00D3_0102);
          legal = 1'b0;
        end
        24: begin
          wr(A_SET0 + P_GRAD, 32'h003D_0102);
          legal = 1'b0;
        end
        25: wr(A_SET0 + P_GRAD, 32'h00CC_0102);
        26: begin
          wr(A_JOB_CTRL, {11'd0, 1'b1, 4'b0000, tag});
          legal = 1'b0;
        end
        27: begin
          wr(A_JOB_BASE + 12'h18, 32'h6000_0000);
          wr(A_JOB_CTRL, {11'd0, 1'b1, 4'b0010, tag});
        end
        28: begin
          wr(A_JOB_BASE + 12'h18, 32'h6000_0000);
          wr(A_JOB_BASE + 12'h30, 32'h5000_0000);
          wr(A_JOB_CTRL, {11'd0, 1'b1, 4'b1110, tag});
        end
        default: ;
      endcase
      wr(A_JOB_PUSH, 32'h0);
      begin
        int count_before;
        logic [31:0] last;
        count_before = start_count;
        next_cycle(HANDOVER_WAIT);
        check(start_count == count_before + (legal ? 1 : 0), $sformatf(
              "rule %0d: start pulses", rule));
        if (legal) begin
          pulse_writes_done();
          next_cycle(2);
          legal_count++;
        end else begin
          illegal_count++;
        end
        rd(A_LAST_STATUS, last);
        check_eq(last, {tag, 16'(legal ? 6'h01 : 6'h21)}, $sformatf("rule %0d: LAST_STATUS", rule));
        if (!legal) begin
          rd(A_LAST_CYCLES, last);
          check_eq(last, DECISION_LAG, $sformatf(
                   "rule %0d: illegal job completes at the decision", rule));
        end
      end
      tag++;
    end

    rd(A_DONE_COUNT, data);
    check_eq(data, 32'(legal_count + illegal_count), "DONE_COUNT after legality jobs");
    check(illegal_count == 20, $sformatf("illegal rules %0d", illegal_count));
    drain_log(entries);
    check(entries.size() == 16, $sformatf(
          "illegal log entries %0d, expected 16 (log full)", entries.size()));
    if (entries.size() > 0) begin
      check_eq(entries[0], log_word(7, 0, 0, 16'h0301), "first illegal log entry");
    end
    rd(A_ERRLOG_COUNT, data);
    check_eq(data, {16'(illegal_count - 16), 16'd0}, "log emptied, overflow counted");
  endtask

  // Shadow copy and parameter-set refusal
  task automatic test_param_sets();
    logic [31:0] entries[$];
    logic [1:0] resp;
    int count_before;
    int coincided;
    $display("test: parameter sets and shadow copy");
    program_set(0);
    program_set(1, 13'd640, 13'd480);
    wr(A_SET1 + P_WTIMEOUT, 32'hDEAD_BEEF);
    wr(A_SET1 + P_GRAD, 32'h0021_F005);
    stage_job(16'h0400, 1, 1, 1, 1);
    count_before = start_count;
    wr(A_JOB_PUSH, 32'h0);
    wait_start(count_before, "set 1 job");
    check(
        started_job.tag == 16'h0400 && started_job.prior_en &&
          started_job.mask_en && started_job.stats_en,
        "started job control fields");
    check(
        started_job.prev_base == 40'h01_1000_0400 && started_job.out_base == 40'h02_4000_0000 &&
          started_job.stats_base == 40'h00_5000_0000,
        "started job addresses");
    check(
        started_par.width == 13'd640 && started_par.height == 13'd480 &&
          started_par.levels == 2'd1 && !started_par.depth12,
        "shadow geometry");
    check(
        started_par.frame_stride == 24'd640 && started_par.mask_stride == 24'd80 &&
          started_par.flow_stride == 24'd5120,
        "shadow strides");
    check(
        started_par.wtimeout == 32'hDEAD_BEEF && started_par.k0 == 8'sh05 &&
          started_par.k1 == -8'sh10 && started_par.shift_s == 4'd1 && started_par.shift_t == 4'd2,
        "shadow timeout and gradient fields");
    check(
        started_par.passes_l0 == 4'd2 && started_par.passes_l1 == 4'd2 &&
          started_par.passes_l2 == 4'd4 && started_par.omega == OMEGA_1_75 &&
          started_par.alpha_sq == 24'h10000 && started_par.conf_rshift == 4'd0 &&
          started_par.conf_gshift == 4'd8 && started_par.stats_shift == 4'd5,
        "shadow defaults");

    // Refuse writes to the set of the running job
    wr(A_SET1 + P_WTIMEOUT, 32'h1, SLVERR);
    rd_check(A_SET1 + P_WTIMEOUT, 32'hDEAD_BEEF, "refused write left the set unchanged");
    wr(A_SET0 + P_WTIMEOUT, 32'h2);
    rd_check(A_SET0 + P_WTIMEOUT, 32'h2, "other set writable");
    rd_check(A_SET1 + P_FRAME_SIZE, {3'd0, 13'd480, 3'd0, 13'd640}, "reads of a busy set allowed");

    // Refuse writes to a set named by a queued job
    stage_job(16'h0401, 0);
    wr(A_JOB_PUSH, 32'h0);
    wr(A_SET0 + P_WTIMEOUT, 32'h3, SLVERR);
    rd_check(A_SET0 + P_WTIMEOUT, 32'h2, "queued set unchanged");

    // Write a set in the cycles around a job start
    // The completing job names set 1 and the starting job set 0, so set 0 must refuse every
    // write, and set 1 must accept a write applied in or after the completion cycle.
    coincided = 0;
    for (int offset = 0; offset < 5; offset++) begin
      logic [1:0] resp0;
      logic [1:0] resp1;
      int unsigned complete_cycle;
      int unsigned apply_cycle;
      bit job_start_cycle;
      if (offset != 0) begin
        program_set(1, 13'd640, 13'd480);
        stage_job(16'h0410 + 16'(offset), 1);
        wr(A_JOB_PUSH, 32'h0);
        stage_job(16'h0420 + 16'(offset), 0);
        wr(A_JOB_PUSH, 32'h0);
        next_cycle(8);
      end
      job_start_cycle = 0;
      fork
        begin
          next_cycle(offset);
          complete_cycle = cycle;
          pulse_writes_done();
        end
        begin
          axil_write(A_SET0 + P_WTIMEOUT, 32'h100 + 32'(offset), 4'hF, resp0);
        end
        begin
          wait_write_applied();
          apply_cycle = cycle;
          job_start_cycle = u_dut.queue_pop;
        end
      join
      check(resp0 === SLVERR, $sformatf(
            "offset %0d: write to the starting job's set refused", offset));
      if (job_start_cycle) begin
        coincided++;
      end
      axil_write(A_SET1 + P_STOP_THRESH, 32'h55, 4'hF, resp1);
      check(resp1 === OKAY, $sformatf("offset %0d: completed job's set writable", offset));
      next_cycle(HANDOVER_WAIT);
      pulse_writes_done();
      next_cycle(4);
    end
    check(coincided > 0, "a parameter write was applied in a job-start cycle");

    // Write the set of a job in the cycle it completes
    // The job is no longer running when the write is applied, so the write is taken.
    coincided = 0;
    for (int offset = 0; offset < 5; offset++) begin
      logic [1:0] resp1;
      logic [31:0] data;
      bit same_cycle;
      stage_job(16'h0430 + 16'(offset), 1);
      wr(A_JOB_PUSH, 32'h0);
      next_cycle(HANDOVER_WAIT);
      same_cycle = 0;
      fork
        axil_write(A_SET1 + P_STOP_THRESH, 32'h60 + 32'(offset), 4'hF, resp1);
        begin
          next_cycle(offset);
          pulse_writes_done();
        end
        begin
          wait_write_applied();
          same_cycle = u_dut.complete_now;
        end
      join
      next_cycle(2);
      if (same_cycle) begin
        coincided++;
        check(resp1 === OKAY, "write in the completion cycle of the set's job taken");
        rd_check(A_SET1 + P_STOP_THRESH, 32'h60 + 32'(offset), "completion-cycle write applied");
      end
    end
    check(coincided > 0, "a parameter write was applied in a completion cycle");
    drain_log(entries);
    check(entries.size() >= 7, $sformatf("parameter refusal entries %0d", entries.size()));
    if (entries.size() >= 1) begin
      check_eq(entries[0], log_word(5, 1, 0, 0), "log parameter refusal of set 1");
    end
    if (entries.size() >= 2) begin
      check_eq(entries[1], log_word(5, 0, 0, 0), "log parameter refusal of set 0");
    end
  endtask

  // Completion, outcome bits and cycle count
  task automatic test_completion();
    logic [31:0] data;
    int unsigned previous_done;
    int unsigned done_cycle;
    $display("test: completion and outcome");
    program_set(0);
    wr(A_IRQ_ENABLE, 32'h7F);
    stage_job(16'h0500, 0);
    wr(A_JOB_PUSH, 32'h0);
    stage_job(16'h0501, 0);
    wr(A_JOB_PUSH, 32'h0);
    next_cycle(HANDOVER_WAIT);
    send_tile_event(ERR_READ, 5'd3, 5'd4);
    send_wdma_event(ERR_WRITE, 5'd5, 5'd6);
    next_cycle(3);
    rd_check(A_IRQ_STATUS, 32'h08, "IRQ error logged");
    check(irq === 1'b1, "irq follows enabled status");
    wr(A_IRQ_STATUS, 32'h08);
    rd_check(A_IRQ_STATUS, 32'h00, "IRQ cleared");
    check(irq === 1'b0, "irq low after clear");
    previous_done = cycle;
    pulse_writes_done();
    next_cycle(3);
    rd_check(A_LAST_STATUS, {16'h0500, 16'h0007}, "LAST_STATUS read and write errors");
    rd_check(A_IRQ_STATUS, 32'h03, "IRQ done and error");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // Count cycles of the queued job from the cycle after the previous completion
    send_wdma_event(ERR_WTIMEOUT, 5'd7, 5'd8);
    next_cycle(20);
    done_cycle = cycle;
    pulse_writes_done();
    next_cycle(3);
    rd_check(A_LAST_STATUS, {16'h0501, 16'h0009}, "LAST_STATUS timeout");
    rd_check(A_LAST_CYCLES, done_cycle - (previous_done + 1), "LAST_CYCLES");
    rd_check(A_IRQ_STATUS, 32'h1B, "IRQ done, error, logged, timeout");
    rd_check(A_DONE_COUNT, 32'd2, "DONE_COUNT");
    wr(A_IRQ_STATUS, 32'h7F);
    wr(A_IRQ_ENABLE, 32'h0);

    // Log with the running tag and tile
    begin
      logic [31:0] entries[$];
      drain_log(entries);
      check(entries.size() == 3, "three event entries");
      if (entries.size() == 3) begin
        check_eq(entries[0], log_word(1, 3, 4, 16'h0500), "read error entry");
        check_eq(entries[1], log_word(2, 5, 6, 16'h0500), "write error entry");
        check_eq(entries[2], log_word(3, 7, 8, 16'h0501), "timeout entry");
      end
    end

    // Sample progress
    prog_tx = 5'd17;
    prog_ty = 5'd9;
    prog_level = 2'd2;
    prog_pass = 4'd11;
    next_cycle(2);
    rd_check(A_PROGRESS, 32'h00B2_0911, "PROGRESS");
    prog_tx = '0;
    prog_ty = '0;
    prog_level = '0;
    prog_pass = '0;
  endtask

  // Abort matched and ignored
  task automatic test_abort();
    logic [31:0] entries[$];
    logic [31:0] data;
    int coincided;
    $display("test: abort");
    program_set(0);
    wr(A_ABORT, 32'h0600);
    rd_check(A_IRQ_STATUS, 32'h28, "abort with no job ignored");
    wr(A_IRQ_STATUS, 32'h7F);
    stage_job(16'h0600, 0);
    wr(A_JOB_PUSH, 32'h0);
    next_cycle(HANDOVER_WAIT);
    units_idle = 1'b0;
    wr(A_ABORT, 32'h0601);
    rd_check(A_STATUS, {16'h0600, 7'd0, 5'd0, 4'b0101}, "wrong tag ignored, job runs");
    wr(A_ABORT, 32'hFFFF_0600, OKAY, 4'b0001);
    next_cycle(2);
    check(job_bus.abort === 1'b1, "abort raised");
    rd_check(A_STATUS, {16'h0600, 7'd0, 5'd0, 4'b0111}, "STATUS aborting");
    pulse_writes_done();
    next_cycle(4);
    rd_check_mask(A_STATUS, 32'h3, 32'h3, "writes_done ignored while units busy under abort");
    units_idle = 1'b1;
    next_cycle(3);
    check(job_bus.abort === 1'b0, "abort released");
    rd_check(A_LAST_STATUS, {16'h0600, 16'h0011}, "LAST_STATUS aborted");
    rd_check(A_IRQ_STATUS, 32'h2D, "IRQ done, aborted, logged, abort ignored");
    wr(A_IRQ_STATUS, 32'h7F);

    // Abort applied in the cycle its job completes
    coincided = 0;
    for (int offset = 0; offset < 4; offset++) begin
      logic [1:0] resp;
      bit same_cycle;
      stage_job(16'h0610 + 16'(offset), 0);
      wr(A_JOB_PUSH, 32'h0);
      next_cycle(HANDOVER_WAIT);
      same_cycle = 0;
      fork
        axil_write(A_ABORT, 32'h0610 + 32'(offset), 4'hF, resp);
        begin
          next_cycle(offset);
          pulse_writes_done();
        end
        begin
          wait_write_applied();
          same_cycle = u_dut.complete_now;
        end
      join
      next_cycle(4);
      rd(A_LAST_STATUS, data);
      if (same_cycle) begin
        coincided++;
        check_eq(data, {16'h0610 + 16'(offset), 16'h0001}, "abort in completion cycle: done");
        rd_check_mask(A_IRQ_STATUS, 32'h20, 32'h20, "abort in completion cycle reported");
      end
      check(
          data[31:16] == 16'h0610 + 16'(offset) &&
            (data[15:0] == 16'h0001 || data[15:0] == 16'h0011),
          $sformatf("offset %0d: job completed, done or aborted (%08h)", offset, data));
      wr(A_IRQ_STATUS, 32'h7F);
    end
    check(coincided > 0, "an abort was applied in a completion cycle");
    drain_log(entries);
    check(entries.size() >= 3, "abort ignored entries");
    if (entries.size() >= 2) begin
      check_eq(entries[0], log_word(8, 0, 0, 16'h0600), "log abort with no job");
      check_eq(entries[1], log_word(8, 0, 0, 16'h0601), "log abort with wrong tag");
    end
  endtask

  // Abort in the start cycle of a job and one cycle after it
  // The first job completes in the cycle writes_done is pulsed, and the job queued behind it
  // starts in the next cycle. The abort names that second job and is delayed by lag cycles, so
  // it is applied in the start cycle (lag 0) or in the cycle after it (lag 1).
  task automatic test_abort_start();
    logic [31:0] entries[$];
    $display("test: abort in the cycles of a job start");
    program_set(0);
    for (int lag = 0; lag < 2; lag++) begin
      logic [15:0] first;
      logic [15:0] second;
      logic [1:0] resp;
      logic [31:0] done_before;
      int count_before;
      int unsigned complete_cycle;
      int unsigned apply_cycle;
      int unsigned done_cycle;
      string what;
      first = 16'h0B00 + 16'(16 * lag);
      second = first + 16'd1;
      what = $sformatf("abort %0d cycles after the start", lag);

      // Run one job and queue a second behind it
      count_before = start_count;
      stage_job(first, 0);
      wr(A_JOB_PUSH, 32'h0);
      expect_job(count_before, first, {what, ", first job"});
      stage_job(second, 0);
      wr(A_JOB_PUSH, 32'h0);
      next_cycle(2);
      wr(A_IRQ_STATUS, 32'h7F);
      rd(A_DONE_COUNT, done_before);

      // Complete the first job while the abort of the second is on its way
      count_before = start_count;
      fork
        axil_write(A_ABORT, 32'(second), 4'hF, resp, lag, lag);
        begin
          complete_cycle = cycle;
          pulse_writes_done();
        end
        begin
          wait_write_applied();
          apply_cycle = cycle;
        end
      join
      check(apply_cycle == complete_cycle + 1 + lag, $sformatf(
            "%s: abort applied in cycle %0d, first job completed in cycle %0d",
            what,
            apply_cycle,
            complete_cycle
            ));
      check(resp === OKAY, {what, ": abort answered OKAY"});

      if (lag == 0) begin
        // Check the ignored abort and let the job run on
        rd_check(A_STATUS, {second, 7'd0, 5'd0, 4'b0101}, {what, ": job running, not aborting"});
        expect_job(count_before, second, {what, ", job passed to the units"});
        check(job_bus.abort === 1'b0, {what, ": abort not raised"});
        rd_check(A_IRQ_STATUS, 32'h29, {what, ": IRQ done, logged, abort ignored"});
        drain_log(entries);
        check(entries.size() == 1, $sformatf("%s: %0d log entries", what, entries.size()));
        if (entries.size() >= 1) begin
          check_eq(entries[0], log_word(8, 0, 0, second), {what, ": log abort ignored"});
        end
        wr(A_IRQ_STATUS, 32'h7F);
        next_cycle(4);
        done_cycle = cycle;
        pulse_writes_done();
        next_cycle(3);
        rd_check(A_LAST_STATUS, {second, 16'h0001}, {what, ": LAST_STATUS done"});
        rd_check(A_LAST_CYCLES, done_cycle - (complete_cycle + 1), {what, ": LAST_CYCLES"});
        rd_check(A_IRQ_STATUS, 32'h01, {what, ": IRQ done only"});
      end else begin
        // Check the job completed as aborted before the units saw it
        next_cycle(2);
        rd_check(A_LAST_STATUS, {second, 16'h0011}, {what, ": LAST_STATUS aborted"});
        rd_check(A_LAST_CYCLES, 32'd2, {what, ": LAST_CYCLES"});
        rd_check(A_IRQ_STATUS, 32'h05, {what, ": IRQ done and aborted"});
        rd_check(A_ERRLOG_COUNT, 32'h0, {what, ": nothing logged"});
        next_cycle(10);
        check(start_count == count_before, {what, ": job never passed to the units"});
      end
      rd_check(A_STATUS, 32'h0, {what, ": idle at the end"});
      rd_check(A_DONE_COUNT, done_before + 32'd2, {what, ": DONE_COUNT"});
      wr(A_IRQ_STATUS, 32'h7F);
    end
  endtask

  // Flush of queued jobs
  task automatic test_flush();
    int count_before;
    int coincided;
    $display("test: flush");
    program_set(0);
    stage_job(16'h0700, 0);
    wr(A_JOB_PUSH, 32'h0);
    next_cycle(HANDOVER_WAIT);
    for (int index = 1; index <= 3; index++) begin
      push_job(16'h0700 + 16'(index), 0);
    end
    rd_check_mask(A_STATUS, {7'd0, 5'd3, 4'b0001}, 32'h0000_FFFF, "three queued");
    wr(A_QUEUE_FLUSH, 32'h2);
    rd_check_mask(A_STATUS, {7'd0, 5'd3, 4'b0001}, 32'h0000_FFFF, "flush without bit 0 ignored");
    wr(A_QUEUE_FLUSH, 32'h1);
    rd_check(A_STATUS, {16'h0700, 7'd0, 5'd0, 4'b0001}, "flushed, running job kept");
    count_before = start_count;
    pulse_writes_done();
    next_cycle(10);
    check(start_count == count_before, "no job after flush");
    rd_check(A_STATUS, 32'h0, "idle after flush");
    push_job(16'h0701, 0);
    wait_start(count_before, "flushed tag reusable");
    pulse_writes_done();
    next_cycle(3);

    // Flush in the cycles around a job start
    // A job leaves the queue in its start cycle, so a flush applied in that cycle must keep it
    // and remove only the jobs behind it. Jobs pushed later must start in order from the head.
    // A negative offset delays the flush write instead of the completion.
    coincided = 0;
    for (int offset = -2; offset < 5; offset++) begin
      logic [15:0] base;
      logic [1:0] resp;
      int unsigned complete_cycle;
      int unsigned apply_cycle;
      bit pop_seen;
      bit kept;
      string what;
      base = 16'h0720 + 16'(8 * (offset + 2));
      what = $sformatf("flush offset %0d", offset);

      // Run one job and queue three behind it
      count_before = start_count;
      stage_job(base, 0);
      wr(A_JOB_PUSH, 32'h0);
      expect_job(count_before, base, {what, ", first job"});
      for (int index = 1; index <= 3; index++) begin
        stage_job(base + 16'(index), 0);
        wr(A_JOB_PUSH, 32'h0);
      end
      next_cycle(2);

      // Complete the running job while the flush is on its way
      count_before = start_count;
      pop_seen = 0;
      fork
        axil_write(A_QUEUE_FLUSH, 32'h1, 4'hF, resp, offset < 0 ? -offset : 0,
                   offset < 0 ? -offset : 0);
        begin
          next_cycle(offset > 0 ? offset : 0);
          complete_cycle = cycle;
          pulse_writes_done();
        end
        begin
          wait_write_applied();
          apply_cycle = cycle;
          pop_seen = u_dut.queue_pop;
        end
      join
      check(resp === OKAY, {what, ": flush answered OKAY"});

      // Check the queue against the start cycle, one cycle after the completion
      kept = apply_cycle >= complete_cycle + 1;
      check(pop_seen == (apply_cycle == complete_cycle + 1), $sformatf(
            "%s: pop %0d in apply cycle %0d, completion in cycle %0d",
            what,
            pop_seen,
            apply_cycle,
            complete_cycle
            ));
      if (pop_seen) begin
        coincided++;
      end
      $display("test: %s applied %0d cycles after the completion", what,
               int'(apply_cycle) - int'(complete_cycle));
      next_cycle(4);
      if (kept) begin
        rd_check(A_STATUS, {base + 16'd1, 7'd0, 5'd0, 4'b0001}, {what, ": started job kept"});
        expect_job(count_before, base + 16'd1, {what, ", job started by the flush cycle"});
        count_before = start_count;
      end else begin
        rd_check(A_STATUS, 32'h0, {what, ": every queued job removed"});
        check(start_count == count_before, {what, ": no job started"});
      end

      // Push two more jobs and run everything to the end
      for (int index = 4; index <= 5; index++) begin
        stage_job(base + 16'(index), 0);
        wr(A_JOB_PUSH, 32'h0);
      end
      if (kept) begin
        pulse_writes_done();
      end
      expect_job(count_before, base + 16'd4, {what, ", first job pushed after the flush"});
      count_before = start_count;
      rd_check(A_STATUS, {base + 16'd4, 7'd0, 5'd1, 4'b0001}, {what, ": one job behind"});
      pulse_writes_done();
      expect_job(count_before, base + 16'd5, {what, ", second job pushed after the flush"});
      count_before = start_count;
      pulse_writes_done();
      next_cycle(10);
      check(start_count == count_before, {what, ": flushed jobs never start"});
      rd_check(A_STATUS, 32'h0, {what, ": idle at the end"});
    end
    check(coincided > 0, "a flush was applied in a job-start cycle");
  endtask

  // Error log order, overflow, pop
  task automatic test_errlog();
    logic [31:0] entries[$];
    logic [31:0] data;
    int coincided;
    $display("test: error log");
    wr(A_IRQ_STATUS, 32'h7F);
    wr(A_ERRLOG_POP, 32'h0);
    rd_check(A_ERRLOG_COUNT, 32'h0, "pop of empty log");
    for (int index = 0; index < 18; index++) begin
      send_tile_event(ERR_READ, 5'(index), 5'(31 - index));
      next_cycle(2);
    end
    rd_check(A_ERRLOG_COUNT, {16'd2, 16'd16}, "log full, two lost");
    rd_check(A_STATUS, 32'h4, "STATUS log not empty");
    rd_check(A_IRQ_STATUS, 32'h48, "IRQ logged and overflow");
    rd_check_mask(A_ERRLOG_HEAD, {2'd0, 5'd31, 5'd0, 4'd1}, 32'hFFFF, "oldest entry kept");
    wr(A_ERRLOG_POP, 32'h0, OKAY, 4'h0);
    rd_check_mask(A_ERRLOG_HEAD, {2'd0, 5'd30, 5'd1, 4'd1}, 32'hFFFF, "pop with no strobes");
    rd_check(A_ERRLOG_COUNT, {16'd2, 16'd15}, "count after pop");

    // Pop and append in the same cycle
    coincided = 0;
    for (int offset = 0; offset < 4; offset++) begin
      bit same_cycle;
      logic [1:0] resp;
      logic [31:0] count_before;
      send_tile_event(ERR_READ, 5'd20, 5'd20);
      next_cycle(2);
      rd(A_ERRLOG_COUNT, count_before);
      check(count_before[4:0] == 5'd16, "log full count_before pop");
      same_cycle = 0;
      fork
        axil_write(A_ERRLOG_POP, 32'h0, 4'hF, resp);
        begin
          next_cycle(offset);
          send_tile_event(ERR_READ, 5'd21 + 5'(offset), 5'd21);
        end
        begin
          wait_write_applied();
          same_cycle = u_dut.log_pop_request && u_dut.log_append;
        end
      join
      next_cycle(2);
      if (same_cycle) begin
        coincided++;
        rd_check(A_ERRLOG_COUNT, {count_before[31:16], 16'd16}, "pop and append of a full log");
      end
      rd(A_ERRLOG_COUNT, data);
      while (data[4:0] > 5'd15) begin
        wr(A_ERRLOG_POP, 32'h0);
        rd(A_ERRLOG_COUNT, data);
      end
    end
    check(coincided > 0, "a pop met an append in one cycle");
    drain_log(entries);
    check(entries.size() == 15, "log drained");
    rd_check(A_ERRLOG_HEAD, 32'h0, "empty head reads zero");
    rd_check(A_STATUS, 32'h0, "STATUS log empty");
  endtask

  // Interrupt clear and set in one cycle
  task automatic test_irq();
    int coincided;
    logic [31:0] data;
    $display("test: interrupt status");
    wr(A_IRQ_STATUS, 32'h7F);
    wr(A_IRQ_ENABLE, 32'h08);
    send_tile_event(ERR_READ, 5'd1, 5'd1);
    next_cycle(3);
    check(irq === 1'b1, "irq on enabled bit");
    wr(A_IRQ_ENABLE, 32'h01);
    next_cycle();
    check(irq === 1'b0, "irq masked");
    wr(A_IRQ_STATUS, 32'h08, OKAY, 4'h0);
    rd_check(A_IRQ_STATUS, 32'h08, "W1C without strobes keeps the bit");
    wr(A_IRQ_STATUS, 32'h10);
    rd_check(A_IRQ_STATUS, 32'h08, "W1C of another bit");
    coincided = 0;
    for (int offset = 0; offset < 5; offset++) begin
      bit same_cycle;
      logic [1:0] resp;
      same_cycle = 0;
      fork
        axil_write(A_IRQ_STATUS, 32'h08, 4'hF, resp);
        begin
          next_cycle(offset);
          send_tile_event(ERR_READ, 5'd2, 5'd2);
        end
        begin
          wait_write_applied();
          same_cycle = u_dut.irq_set[IRQ_LOGGED];
        end
      join
      next_cycle(3);
      rd(A_IRQ_STATUS, data);
      if (same_cycle) begin
        coincided++;
        check_eq(data, 32'h08, "event wins over clear in one cycle");
      end
      wr(A_IRQ_STATUS, 32'h08);
    end
    check(coincided > 0, "a clear met an event in one cycle");
    wr(A_IRQ_ENABLE, 32'h0);
    begin
      logic [31:0] entries[$];
      drain_log(entries);
    end
  endtask

  // Forward-backward check enable and parameters
  task automatic test_fb_params();
    logic [11:0] fb_regs[3];
    logic [31:0] entries[$];
    int count_before;
    $display("test: forward-backward check parameters");
    fb_regs = '{P_FB_ALPHA, P_FB_BETA, P_FB_CONF_CAP};
    program_set(0);
    program_set(1, 13'd640, 13'd480);

    // Copy the enable and the three parameters at the start
    wr(A_SET1 + P_FB_ALPHA, 32'hFFFF_1234);
    wr(A_SET1 + P_FB_BETA, 32'h0001_00A5);
    wr(A_SET1 + P_FB_CONF_CAP, 32'h0000_01C3);
    rd_check(A_SET1 + P_FB_ALPHA, 32'h0000_1234, "FB_ALPHA keeps bits 15:0");
    rd_check(A_SET1 + P_FB_BETA, 32'h0000_00A5, "FB_BETA keeps bits 15:0");
    rd_check(A_SET1 + P_FB_CONF_CAP, 32'h0000_00C3, "FB_CONF_CAP keeps bits 7:0");
    rd_check(A_SET0 + P_FB_ALPHA, 32'h0000_028F, "set 0 FB_ALPHA untouched");
    wr(A_JOB_BASE + 12'h18, 32'h6000_0000);
    wr(A_JOB_CTRL, {11'd0, 1'b1, 4'b0011, 16'h0D00});
    rd_check(A_JOB_CTRL, {11'd0, 1'b1, 4'b0011, 16'h0D00}, "JOB_CTRL check enable");
    count_before = start_count;
    wr(A_JOB_PUSH, 32'h0);
    wait_start(count_before, "check job");
    check(started_job.fb_en && started_job.prior_en && started_par.width == 13'd640,
          "started job: check enable");
    check(
        started_par.fb_alpha == 16'h1234 && started_par.fb_beta == 16'h00A5 &&
          started_par.fb_conf_cap == 8'hC3,
        $sformatf(
        "shadow check parameters %04h %04h %02h",
        started_par.fb_alpha,
        started_par.fb_beta,
        started_par.fb_conf_cap
        ));

    // Queue a job without the check on the other set
    wr(A_JOB_CTRL, {11'd0, 1'b0, 4'b0010, 16'h0D01});
    wr(A_JOB_PUSH, 32'h0);

    // Refuse writes of either set while a job names it
    foreach (fb_regs[index]) begin
      wr(A_SET1 + fb_regs[index], 32'h0000_5A5A, SLVERR);
      wr(A_SET0 + fb_regs[index], 32'h0000_5A5A, SLVERR);
    end
    rd_check(A_SET1 + P_FB_ALPHA, 32'h0000_1234, "refused FB_ALPHA write");
    rd_check(A_SET1 + P_FB_BETA, 32'h0000_00A5, "refused FB_BETA write");
    rd_check(A_SET1 + P_FB_CONF_CAP, 32'h0000_00C3, "refused FB_CONF_CAP write");
    rd_check(A_SET0 + P_FB_ALPHA, 32'h0000_028F, "refused set 0 FB_ALPHA write");
    rd_check(A_SET0 + P_FB_BETA, 32'h0000_0008, "refused set 0 FB_BETA write");
    rd_check(A_SET0 + P_FB_CONF_CAP, 32'h0000_0000, "refused set 0 FB_CONF_CAP write");
    drain_log(entries);
    check(entries.size() == 6, $sformatf("set-in-use entries %0d, expected 6", entries.size()));
    foreach (entries[index]) begin
      check_eq(entries[index], log_word(5, index % 2 == 0 ? 1 : 0, 0, 0), "set-in-use entry");
    end

    // Run both jobs out and write the sets again
    count_before = start_count;
    pulse_writes_done();
    wait_start(count_before, "job without the check");
    check(started_job.tag == 16'h0D01 && !started_job.fb_en && started_par.width == 13'd1920,
          "second job: check disabled");
    check(
        started_par.fb_alpha == 16'h028F && started_par.fb_beta == 16'h0008 &&
            started_par.fb_conf_cap == 8'h00,
        "second job: reset check parameters");
    wr(A_SET1 + P_FB_CONF_CAP, 32'h0000_00FF);
    rd_check(A_SET1 + P_FB_CONF_CAP, 32'h0000_00FF, "set 1 writable once its job completed");
    pulse_writes_done();
    next_cycle(3);
    rd_check(A_LAST_STATUS, {16'h0D01, 16'h0001}, "second job done");
    wr(A_SET0 + P_FB_BETA, 32'h0000_FFFF);
    rd_check(A_SET0 + P_FB_BETA, 32'h0000_FFFF, "set 0 writable once idle");
    wr(A_IRQ_STATUS, 32'h7F);
  endtask

  // Read errors of the check stream
  task automatic test_check_events();
    logic [31:0] entries[$];
    $display("test: check stream events");
    program_set(0);
    wr(A_IRQ_STATUS, 32'h7F);

    // Log an event with the job tag and complete the job with a read error
    stage_job(16'h0E00, 0);
    wr(A_JOB_PUSH, 32'h0);
    next_cycle(HANDOVER_WAIT);
    send_check_event(5'd6, 5'd2);
    next_cycle(2);
    rd_check(A_STATUS, {16'h0E00, 7'd0, 5'd0, 4'b0101}, "check event logged, job runs");
    pulse_writes_done();
    next_cycle(3);
    rd_check(A_LAST_STATUS, {16'h0E00, 16'h0003}, "check event: LAST_STATUS read error");
    rd_check(A_IRQ_STATUS, 32'h0B, "check event: IRQ done, error, logged");
    drain_log(entries);
    check(entries.size() == 1, $sformatf("check event: %0d entries", entries.size()));
    if (entries.size() == 1) begin
      check_eq(entries[0], log_word(9, 6, 2, 16'h0E00), "check event entry");
    end
    wr(A_IRQ_STATUS, 32'h7F);

    // Log an event of no running job with the last tag and no outcome
    send_check_event(5'd1, 5'd7);
    next_cycle(2);
    rd_check(A_LAST_STATUS, {16'h0E00, 16'h0003}, "idle check event leaves LAST_STATUS");
    rd_check(A_IRQ_STATUS, 32'h08, "idle check event: logged only");
    drain_log(entries);
    check(entries.size() == 1 && entries[0] == log_word(9, 1, 7, 16'h0E00),
          "idle check event logged with the last tag");
    stage_job(16'h0E01, 0);
    wr(A_JOB_PUSH, 32'h0);
    next_cycle(HANDOVER_WAIT);
    pulse_writes_done();
    next_cycle(3);
    rd_check(A_LAST_STATUS, {16'h0E01, 16'h0001}, "idle check event not carried into the next job");
    wr(A_IRQ_STATUS, 32'h7F);

    // Take events of every combination of sources in one cycle
    for (int pattern = 1; pattern < 8; pattern++) begin
      logic [15:0] tag;
      logic [31:0] expected[$];
      logic [15:0] outcome;
      int unsigned takes[$];
      tag = 16'h0E10 + 16'(pattern);
      stage_job(tag, 0);
      wr(A_JOB_PUSH, 32'h0);
      next_cycle(HANDOVER_WAIT);
      fork
        if (pattern[0]) send_tile_event(ERR_READ, 5'd1, 5'(pattern));
        if (pattern[1]) send_check_event(5'd2, 5'(pattern));
        if (pattern[2]) send_wdma_event(ERR_WRITE, 5'd3, 5'(pattern));
      join
      outcome = 16'h0001;
      if (pattern[0]) begin
        expected.push_back(log_word(1, 1, pattern, tag));
        takes.push_back(tile_take_cycle);
        outcome |= 16'h0002;
      end
      if (pattern[1]) begin
        expected.push_back(log_word(9, 2, pattern, tag));
        takes.push_back(check_take_cycle);
        outcome |= 16'h0002;
      end
      if (pattern[2]) begin
        expected.push_back(log_word(2, 3, pattern, tag));
        takes.push_back(wdma_take_cycle);
        outcome |= 16'h0004;
      end
      foreach (takes[index]) begin
        check(takes[index] == takes[0], $sformatf(
              "sources %0d: events taken in cycles %0d and %0d", pattern, takes[0], takes[index]));
      end
      next_cycle(4);
      pulse_writes_done();
      next_cycle(3);
      rd_check(A_LAST_STATUS, {tag, outcome}, $sformatf("sources %0d: LAST_STATUS", pattern));
      rd_check(A_IRQ_STATUS, 32'h0B, $sformatf("sources %0d: IRQ done, error, logged", pattern));
      drain_log(entries);
      check(entries.size() == expected.size(), $sformatf(
            "sources %0d: %0d entries, expected %0d", pattern, entries.size(), expected.size()));
      foreach (expected[index]) begin
        if (index < entries.size()) begin
          check_eq(entries[index], expected[index], $sformatf(
                   "sources %0d: entry %0d in order tile, check, write", pattern, index));
        end
      end
      wr(A_IRQ_STATUS, 32'h7F);
    end

    // Take events while register writes add entries of their own, and back to back
    stage_job(16'h0E20, 0);
    wr(A_JOB_PUSH, 32'h0);
    next_cycle(HANDOVER_WAIT);
    for (int offset = 0; offset < 5; offset++) begin
      logic [31:0] events[$];
      int abort_entries;
      logic [1:0] resp;
      fork
        axil_write(A_ABORT, 32'h7E00 + 32'(offset), 4'hF, resp);
        begin
          next_cycle(offset);
          fork
            send_tile_event(ERR_READ, 5'd4, 5'(offset));
            begin
              send_check_event(5'd5, 5'(offset));
              send_check_event(5'd6, 5'(offset));
            end
            send_wdma_event(ERR_WTIMEOUT, 5'd7, 5'(offset));
          join
        end
      join
      next_cycle(HANDOVER_WAIT);
      drain_log(entries);
      abort_entries = 0;
      foreach (entries[index]) begin
        if (entries[index] == log_word(8, 0, 0, 16'h7E00 + 16'(offset))) begin
          abort_entries++;
        end else begin
          events.push_back(entries[index]);
        end
      end
      check(abort_entries == 1, $sformatf("offset %0d: ignored abort logged once", offset));
      check(events.size() == 4, $sformatf(
            "offset %0d: %0d event entries, expected 4", offset, events.size()));

      // Keep the order of the events taken together, the held-back one anywhere after its own
      if (events.size() == 4) begin
        int second;
        second = -1;
        foreach (events[index]) begin
          if (events[index] == log_word(9, 6, offset, 16'h0E20)) begin
            second = index;
          end
        end
        check(second >= 2, $sformatf("offset %0d: second check event at entry %0d", offset, second
              ));
        if (second >= 0) begin
          events.delete(second);
        end
        check_eq(events[0], log_word(1, 4, offset, 16'h0E20), "tile event first");
        check_eq(events[1], log_word(9, 5, offset, 16'h0E20), "check event second");
        check_eq(events[2], log_word(3, 7, offset, 16'h0E20), "write event third");
      end
    end
    pulse_writes_done();
    next_cycle(3);
    rd_check(A_LAST_STATUS, {16'h0E20, 16'h000B}, "read error and timeout outcome");
    wr(A_IRQ_STATUS, 32'h7F);
  endtask

  // Abort one job at a cycle offset from its start cycle
  // The job either waits behind a filler job, whose completion sets its start cycle, or is pushed
  // to the idle block just before the abort. An illegal job asks for the check without the prior.
  task automatic abort_at_offset(input bit legal, input bit queued, input int offset,
                                 input logic [15:0] tag);
    logic [31:0] entries[$];
    logic [31:0] expected[$];
    logic [31:0] ctrl;
    logic [31:0] done_before;
    logic [31:0] status;
    logic [31:0] data;
    logic [15:0] outcome;
    logic [1:0] resp;
    logic [1:0] status_resp;
    logic [6:0] irq_expected;
    int unsigned start;
    int unsigned apply;
    int unsigned push_apply;
    int unsigned done_cycle;
    int unsigned cycles_expected;
    int count_before;
    bit handed_over;
    string what;
    what = legal ? "legal job" : "illegal job";
    what = {what, queued ? " queued" : " pushed to the idle block"};
    what = {what, $sformatf(", abort at start %0s%0d", offset < 0 ? "" : "+", offset)};
    $display("test: %s", what);
    ctrl = {11'd0, !legal, 4'b0000, tag};
    model_tag = tag;
    rd(A_DONE_COUNT, done_before);
    wr(A_IRQ_STATUS, 32'h7F);

    if (queued) begin
      // Run a filler job and queue the job behind it
      count_before = start_count;
      stage_job(tag ^ 16'h8000, 0);
      wr(A_JOB_PUSH, 32'h0);
      expect_job(count_before, tag ^ 16'h8000, {what, ", filler job"});
      wr(A_JOB_CTRL, ctrl);
      wr(A_JOB_PUSH, 32'h0);
      next_cycle(2);
      count_before = start_count;

      // Complete the filler while the abort is on its way
      fork
        axil_write(A_ABORT, 32'(tag), 4'hF, resp, offset > 0 ? offset : 0, offset > 0 ? offset : 0);
        begin
          next_cycle(offset < 0 ? -offset : 0);
          start = cycle + 1;
          pulse_writes_done();
        end
        begin
          wait_write_applied();
          apply = cycle;
          axil_read(A_STATUS, status, status_resp);
        end
      join
    end else begin
      // Push the job and write the abort behind it
      wr(A_JOB_CTRL, ctrl);
      count_before = start_count;
      fork
        begin
          axil_write(A_JOB_PUSH, 32'h0, 4'hF, resp);
          check(resp === OKAY, {what, ": push answered OKAY"});
          axil_write(A_ABORT, 32'(tag), 4'hF, resp, offset - 2, offset - 2);
        end
        begin
          wait_write_applied();
          push_apply = cycle;
          start = push_apply + 1;
          next_cycle();
          wait_write_applied();
          apply = cycle;
          axil_read(A_STATUS, status, status_resp);
        end
      join
    end
    check(apply == start + offset, $sformatf(
          "%s: abort applied in cycle %0d, start cycle %0d", what, apply, start));
    check(resp === OKAY, {what, ": abort answered OKAY"});

    // Check STATUS in the cycle after the abort, with the log bit left open
    if (offset >= 0) begin
      if (offset == 0) begin
        data = {tag, 7'd0, 5'd0, 4'b0001};
      end else if (legal || offset < DECISION_LAG) begin
        data = {tag, 7'd0, 5'd0, 4'b0011};
      end else begin
        data = 32'h0;
      end
      check(status_resp === OKAY && (status & 32'hFFFF_FFFB) == data, $sformatf(
            "%s: STATUS %08h in the cycle after the abort, expected %08h", what, status, data));
    end

    // Work out the outcome from the cycle the abort was applied
    handed_over  = legal && (offset <= 0 || offset >= DECISION_LAG);
    irq_expected = 7'h01;
    expected.delete();
    if (legal && offset <= 0) begin
      // The abort is ignored and the job runs until its writes are done
      next_cycle(HANDOVER_WAIT);
      units_idle = 1'b1;
      done_cycle = cycle;
      pulse_writes_done();
      outcome = 16'h0001;
      cycles_expected = done_cycle - start;
      irq_expected |= 7'h28;
      expected.push_back(log_word(8, 0, 0, tag));
    end else if (offset >= 1 && offset < DECISION_LAG) begin
      // The abort completes the job in the next cycle, before any legality decision
      outcome = 16'h0011;
      cycles_expected = offset + 1;
      irq_expected |= 7'h04;
    end else if (legal) begin
      // The units see abort from the hand-over or from the cycle after the write
      next_cycle(UNIT_ABORT_LAG + 6);
      outcome = 16'h0011;
      cycles_expected = (offset == DECISION_LAG ? HANDOVER_LAG : offset + 1) + UNIT_ABORT_LAG;
      irq_expected |= 7'h04;
    end else begin
      while (cycle <= start + DECISION_LAG + 1) begin
        next_cycle();
      end
      outcome = 16'h0021;
      cycles_expected = DECISION_LAG;
      irq_expected |= 7'h2A;
      if (offset < DECISION_LAG) begin
        expected.push_back(log_word(8, 0, 0, tag));
      end
      expected.push_back(log_word(7, 0, 0, tag));
      if (offset >= DECISION_LAG) begin
        expected.push_back(log_word(8, 0, 0, tag));
      end
    end
    next_cycle(4);

    // Check the hand-over to the units
    check(start_count == count_before + (handed_over ? 1 : 0), $sformatf(
          "%s: %0d starts, expected %0d", what, start_count - count_before, handed_over));
    if (handed_over && start_count == count_before + 1) begin
      check(start_cycle == start + HANDOVER_LAG, $sformatf(
            "%s: passed to the units in cycle %0d, expected %0d",
            what,
            start_cycle,
            start + HANDOVER_LAG
            ));
      check(started_abort == (offset == DECISION_LAG), $sformatf(
            "%s: abort %0d at the hand-over", what, started_abort));
    end

    // Check the registers of the completed job
    rd_check(A_LAST_STATUS, {tag, outcome}, {what, ": LAST_STATUS"});
    rd_check(A_LAST_CYCLES, cycles_expected, {what, ": LAST_CYCLES"});
    rd_check(A_IRQ_STATUS, 32'(irq_expected), {what, ": IRQ_STATUS"});
    rd_check(A_DONE_COUNT, done_before + (queued ? 32'd2 : 32'd1), {what, ": DONE_COUNT"});
    rd_check(A_STATUS, {29'd0, expected.size() != 0, 2'b00}, {what, ": STATUS after completion"});
    drain_log(entries);
    check(entries.size() == expected.size(), $sformatf(
          "%s: %0d log entries, expected %0d", what, entries.size(), expected.size()));
    if (entries.size() == expected.size()) begin
      // An abort ignored in the cycle an illegal job completes may go either side of its entry
      if (!legal && offset == DECISION_LAG && entries.size() == 2 && entries[0] == expected[1]) begin
        entries.reverse();
      end
      foreach (expected[index]) begin
        check_eq(entries[index], expected[index], $sformatf("%s: log entry %0d", what, index));
      end
    end
    rd_check(A_STATUS, 32'h0, {what, ": STATUS idle"});
    check(units_idle, {what, ": stand-in units idle at the end"});
  endtask

  task automatic test_abort_offsets();
    $display("test: abort at every cycle offset from the start");
    program_set(0, 13'd64, 13'd48);
    model_units = 1'b1;
    for (int legal = 1; legal >= 0; legal--) begin
      for (int offset = -2; offset <= 14; offset++) begin
        abort_at_offset(legal != 0, 1'b1, offset, 16'h0C00 + 16'(256 * legal) + 16'(offset + 2));
      end
      for (int offset = 2; offset <= 14; offset++) begin
        abort_at_offset(legal != 0, 1'b0, offset, 16'h0C40 + 16'(256 * legal) + 16'(offset));
      end
    end
    model_units = 1'b0;
  endtask

  // Access in the first cycle after reset, and reset under traffic
  task automatic test_reset_traffic();
    logic [31:0] data;
    int start_count_at_reset;
    $display("test: reset under traffic and first cycle after reset");
    program_set(1);
    stage_job(16'h0900, 1);
    wr(A_JOB_PUSH, 32'h0);
    stage_job(16'h0901, 1);
    wr(A_JOB_PUSH, 32'h0);
    send_tile_event(ERR_READ, 5'd1, 5'd1);
    wr(A_IRQ_ENABLE, 32'h7F);

    // Reset with a write half done and a read pending
    awvalid = 1'b1;
    awaddr  = A_IRQ_ENABLE;
    arvalid = 1'b1;
    araddr  = A_ID;
    next_cycle();
    awvalid = 1'b0;
    arvalid = 1'b0;

    // Present a whole write while reset is asserted; it must leave no trace
    rst_n   = 1'b0;
    awvalid = 1'b1;
    awaddr  = A_IRQ_ENABLE;
    wvalid  = 1'b1;
    wdata   = 32'h7F;
    wstrb   = 4'hF;
    bready  = 1'b1;
    next_cycle(2);
    apply_reset(1);
    start_count_at_reset = start_count;

    // Present a write and a read in the first cycle after reset
    awvalid = 1'b1;
    awaddr = A_JOB_CTRL;
    wvalid = 1'b1;
    wdata = 32'h0001_0A00;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = A_SET1 + P_FRAME_SIZE;
    #1;
    check(awready && wready && arready, "handshakes ready in the first cycle after reset");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    next_cycle();
    #1;
    check(bvalid && bresp == OKAY && rvalid && rresp == OKAY && rdata == 32'h0,
          "first-cycle write and read answered");
    next_cycle();
    bready = 1'b0;
    rready = 1'b0;
    check(start_count_at_reset == start_count, "no start from jobs lost in reset");
    rd_check(A_JOB_CTRL, 32'h0001_0A00, "first-cycle write applied");
    rd_check(A_SET1 + P_FRAME_SIZE, 32'h0, "set 1 reset");
    rd_check(A_STATUS, 32'h0, "queue emptied by reset");
    rd_check(A_ERRLOG_COUNT, 32'h0, "log emptied by reset");
    rd_check(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    rd_check(A_DONE_COUNT, 32'h0, "DONE_COUNT reset");
    check(job_bus.abort === 1'b0, "abort low after reset");

    // Push in the first cycle after reset
    // Reset clears the staging registers and the sets, so the pushed job is tag 0 on the
    // reset set (width 0) and completes as illegal.
    begin
      int count_before;
      logic [31:0] entries[$];
      count_before = start_count;
      apply_reset(2);
      awvalid = 1'b1;
      awaddr  = A_JOB_PUSH;
      wvalid  = 1'b1;
      wdata   = 32'h0;
      #1;
      check(awready && wready, "push accepted in the first cycle after reset");
      next_cycle();
      awvalid = 1'b0;
      wvalid  = 1'b0;
      bready  = 1'b1;
      next_cycle(3);
      bready = 1'b0;
      next_cycle(HANDOVER_WAIT);
      rd_check(A_LAST_STATUS, 32'h0000_0021, "first-cycle push ran and completed as illegal");
      rd_check(A_DONE_COUNT, 32'h1, "first-cycle push completed once");
      check(start_count == count_before, "illegal job never pulses start");
      drain_log(entries);
      check(entries.size() == 1 && entries[0] == log_word(7, 0, 0, 0), "illegal entry logged");
    end
  endtask

  // Reference model of the camera contexts
  // Every event carries the cycle in which it is applied. Within one cycle an update goes before
  // an invalidation, so the invalidation wins.
  typedef struct {
    bit valid;
    logic [15:0] tag;
    logic [15:0] updates;
    logic [39:0] base;
    logic [12:0] width;
    logic [12:0] height;
    logic [23:0] stride;
  } model_ctx_t;

  typedef struct {
    int unsigned cycle;
    bit update;
    int camera;
    model_ctx_t fields;
    logic [3:0] mask;
  } ctx_event_t;

  typedef struct {
    logic [15:0] tag;
    int set;
    int camera;
    prior_src_e source;
    bit address_bit;
    bit update;
    bit fb;
    logic [39:0] out_base;
    logic [39:0] prior_base;
  } ctx_job_t;

  typedef struct {
    bit prior_en;
    logic [39:0] prior_base;
    logic [31:0] word;
    bit miss;
  } resolved_t;

  typedef enum int {
    END_DONE,
    END_READ_ERR,
    END_CHECK_ERR,
    END_WRITE_ERR,
    END_WTIMEOUT,
    END_ABORT
  } job_end_e;

  localparam int FILLER_SET = 3;
  localparam longint unsigned ADDRESS_TOP = 64'h100_0000_0000;

  model_ctx_t model_ctx[4];
  ctx_event_t ctx_events[$];
  logic [12:0] set_width[4];
  logic [12:0] set_height[4];
  logic [23:0] set_stride[4];

  function automatic void model_reset();
    foreach (model_ctx[camera]) begin
      model_ctx[camera] = '{valid: 1'b0, default: '0};
    end
    ctx_events.delete();
    foreach (set_width[set]) begin
      set_width[set]  = '0;
      set_height[set] = '0;
      set_stride[set] = '0;
    end
  endfunction

  // Apply every event of a cycle before the given one
  function automatic void model_advance(input int unsigned limit);
    while (1) begin
      int pick;
      pick = -1;
      foreach (ctx_events[index]) begin
        if (ctx_events[index].cycle < limit) begin
          if (pick < 0 || ctx_events[index].cycle < ctx_events[pick].cycle ||
              (ctx_events[index].cycle == ctx_events[pick].cycle && ctx_events[index].update &&
               !ctx_events[pick].update)) begin
            pick = index;
          end
        end
      end
      if (pick < 0) begin
        break;
      end
      if (ctx_events[pick].update) begin
        logic [15:0] updates;
        updates = model_ctx[ctx_events[pick].camera].updates + 16'd1;
        model_ctx[ctx_events[pick].camera] = ctx_events[pick].fields;
        model_ctx[ctx_events[pick].camera].updates = updates;
      end else begin
        for (int camera = 0; camera < 4; camera++) begin
          if (ctx_events[pick].mask[camera]) begin
            model_ctx[camera].valid = 1'b0;
          end
        end
      end
      ctx_events.delete(pick);
    end
  endfunction

  function automatic void model_update(input int unsigned at, input ctx_job_t job, input bit valid);
    ctx_event_t event_entry;
    event_entry.cycle = at;
    event_entry.update = 1'b1;
    event_entry.camera = job.camera;
    event_entry.mask = '0;
    event_entry.fields = '{
        valid: valid,
        tag: job.tag,
        updates: '0,
        base: job.out_base,
        width: set_width[job.set],
        height: set_height[job.set],
        stride: set_stride[job.set]
    };
    ctx_events.push_back(event_entry);
  endfunction

  function automatic void model_invalidate(input int unsigned at, input logic [3:0] mask);
    ctx_event_t event_entry;
    event_entry.cycle  = at;
    event_entry.update = 1'b0;
    event_entry.camera = 0;
    event_entry.mask   = mask;
    event_entry.fields = '{valid: 1'b0, default: '0};
    ctx_events.push_back(event_entry);
  endfunction

  // Resolve a job's prior against the model's contexts
  function automatic resolved_t model_resolve(input ctx_job_t job);
    resolved_t  resolved;
    model_ctx_t context_now;
    context_now = model_ctx[job.camera];
    resolved = '{prior_en: 1'b0, miss: 1'b0, default: '0};
    resolved.word[1:0] = 2'(job.camera);
    if (job.source == PRIOR_ADDRESS) begin
      resolved.prior_en   = 1'b1;
      resolved.prior_base = job.prior_base;
      resolved.word[5:4]  = 2'd1;
    end else if (job.source == PRIOR_CONTEXT) begin
      if (context_now.valid && context_now.width == set_width[job.set] &&
          context_now.height == set_height[job.set] && context_now.stride == set_stride[job.set]) begin
        resolved.prior_en = 1'b1;
        resolved.prior_base = context_now.base;
        resolved.word[5:4] = 2'd2;
        resolved.word[31:16] = context_now.tag;
      end else begin
        resolved.miss = 1'b1;
        resolved.word[8] = 1'b1;
      end
    end
    return resolved;
  endfunction

  // Region end of a base with a set's geometry, in 64 bits
  function automatic longint unsigned region_end(input logic [39:0] base, input int set);
    return longint'(base) + longint'(set_stride[set]) * (longint'(set_height[set]) - 1) +
        8 * longint'(set_width[set]);
  endfunction

  // Legality of a job whose other settings are legal
  function automatic bit model_legal(input ctx_job_t job, input resolved_t resolved);
    longint unsigned out_end;
    longint unsigned prior_end;
    if (set_width[job.set] < 32 || set_width[job.set] > 4096 || set_height[job.set] < 32 ||
        set_height[job.set] > 4096) begin
      return 1'b0;
    end
    if (set_stride[job.set][3:0] != 4'd0 || set_stride[job.set] < 24'(8 * set_width[job.set])) begin
      return 1'b0;
    end
    if (job.out_base[3:0] != 4'd0 || (resolved.prior_en && resolved.prior_base[3:0] != 4'd0)) begin
      return 1'b0;
    end
    if (job.fb && job.source == PRIOR_NONE) begin
      return 1'b0;
    end
    out_end = region_end(job.out_base, job.set);
    if (out_end > ADDRESS_TOP) begin
      return 1'b0;
    end
    if (resolved.prior_en) begin
      prior_end = region_end(resolved.prior_base, job.set);
      if (prior_end > ADDRESS_TOP) begin
        return 1'b0;
      end
      if (longint'(resolved.prior_base) < out_end && longint'(job.out_base) < prior_end) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic ctx_job_t make_job(
      input logic [15:0] tag, input int set, input int camera, input prior_src_e source,
      input bit update, input logic [39:0] out_base, input logic [39:0] prior_base = '0);
    ctx_job_t job;
    job.tag = tag;
    job.set = set;
    job.camera = camera;
    job.source = source;
    job.address_bit = 1'b0;
    job.update = update;
    job.fb = 1'b0;
    job.out_base = out_base;
    job.prior_base = prior_base;
    return job;
  endfunction

  // Program a one-level set and note its geometry
  task automatic program_ctx_set(input int set, input int width, input int height,
                                 input int stride);
    wr(set_base(set) + P_FRAME_SIZE, {3'd0, 13'(height), 3'd0, 13'(width)});
    wr(set_base(set) + P_FORMAT, 32'h10);
    wr(set_base(set) + P_FRAME_STRIDE, 32'(width));
    wr(set_base(set) + P_FLOW_STRIDE, 32'(stride));
    set_width[set]  = 13'(width);
    set_height[set] = 13'(height);
    set_stride[set] = 24'(stride);
  endtask

  task automatic stage_ctx_job(input ctx_job_t job);
    logic [31:0] ctrl;
    ctrl = {
      6'd0,
      2'(job.camera),
      job.update,
      job.source == PRIOR_CONTEXT,
      1'(job.set >> 1),
      job.fb,
      2'b00,
      job.source == PRIOR_ADDRESS || job.address_bit,
      1'(job.set),
      job.tag
    };
    wr(A_JOB_BASE + 12'h18, job.prior_base[31:0]);
    wr(A_JOB_BASE + 12'h1C, {24'd0, job.prior_base[39:32]});
    wr(A_JOB_BASE + 12'h28, job.out_base[31:0]);
    wr(A_JOB_BASE + 12'h2C, {24'd0, job.out_base[39:32]});
    wr(A_JOB_CTRL, ctrl);
  endtask

  // Compare the started job with the resolution of the model
  task automatic check_job_bus(input ctx_job_t job, input resolved_t resolved, input string what);
    check(started_job.tag == job.tag, $sformatf(
          "%s: tag %04h passed to the units, expected %04h", what, started_job.tag, job.tag));
    check(started_job.prior_en == resolved.prior_en, $sformatf(
          "%s: prior enable %0d, expected %0d", what, started_job.prior_en, resolved.prior_en));
    if (resolved.prior_en) begin
      check(
          started_job.prior_base == resolved.prior_base, $sformatf(
          "%s: prior base %010h, expected %010h", what, started_job.prior_base, resolved.prior_base
          ));
    end
    check_eq(started_job.source_word, resolved.word, {what, ": source word"});
    check(started_job.fb_en == job.fb, {what, ": check enable passed on"});
    check(started_job.out_base == job.out_base, {what, ": output base"});
  endtask

  // Read back every context against the model
  task automatic check_contexts(input string what);
    model_advance(cycle);
    for (int camera = 0; camera < 4; camera++) begin
      model_ctx_t expected;
      string name;
      expected = model_ctx[camera];
      name = $sformatf("%s: context %0d", what, camera);
      rd_check(ctx_base(camera) + C_STATE, {expected.tag, 15'd0, expected.valid}, {
               name, " CTX_STATE"});
      rd_check(ctx_base(camera) + C_UPDATES, {16'd0, expected.updates}, {name, " CTX_UPDATES"});
      rd_check(ctx_base(camera) + C_BASE_LO, expected.base[31:0], {name, " CTX_BASE_LO"});
      rd_check(ctx_base(camera) + C_BASE_HI, {24'd0, expected.base[39:32]}, {name, " CTX_BASE_HI"});
      rd_check(ctx_base(camera) + C_SIZE, {3'd0, expected.height, 3'd0, expected.width}, {
               name, " CTX_SIZE"});
      rd_check(ctx_base(camera) + C_STRIDE, {8'd0, expected.stride}, {name, " CTX_STRIDE"});
    end
  endtask

  // Write CTX_INVALIDATE and note the cycle it is applied in
  task automatic invalidate_contexts(input logic [3:0] mask, output int unsigned apply);
    logic [1:0] resp;
    fork
      axil_write(A_CTX_INVALIDATE, {28'd0, mask}, 4'hF, resp);
      begin
        wait_write_applied();
        apply = cycle;
      end
    join
    check(resp === OKAY, "CTX_INVALIDATE answered OKAY");
    model_invalidate(apply, mask);
  endtask

  // Compare the drained log with the expected entries
  // With either_order set, the last two expected entries may come in either order.
  task automatic check_log(input logic [31:0] expected[$], input string what,
                           input bit either_order = 1'b0);
    logic [31:0] entries[$];
    drain_log(entries);
    check(entries.size() == expected.size(), $sformatf(
          "%s: %0d log entries, expected %0d", what, entries.size(), expected.size()));
    if (entries.size() == expected.size()) begin
      int last;
      last = entries.size() - 1;
      if (either_order && last >= 1 && entries[last] == expected[last-1] &&
          entries[last-1] == expected[last]) begin
        entries[last]   = expected[last];
        entries[last-1] = expected[last-1];
      end
      foreach (expected[index]) begin
        check_eq(entries[index], expected[index], $sformatf("%s: log entry %0d", what, index));
      end
    end
  endtask

  // Push a filler job and wait until the units have it
  task automatic start_filler(input logic [15:0] tag, input string what);
    ctx_job_t filler;
    int count_before;
    filler = make_job(tag, FILLER_SET, 0, PRIOR_NONE, 1'b0, 40'h80_0000_0000);
    stage_ctx_job(filler);
    count_before = start_count;
    wr(A_JOB_PUSH, 32'h0);
    wait_start(count_before, {what, ", filler job"});
  endtask

  // Run one job behind a filler and check its resolution, outcome, log and context update
  // The filler completes in the cycle writes_done is pulsed, so the job starts in the next cycle.
  // An abort is written with abort_offset cycles of delay and lands that many cycles after the
  // start cycle.
  task automatic run_ctx_job(input ctx_job_t job, input job_end_e kind, input int abort_offset,
                             input string what, output resolved_t resolved, output bit legal);
    logic [31:0] expected[$];
    logic [31:0] entries[$];
    logic [15:0] outcome;
    logic [6:0] irq_expected;
    logic [1:0] resp;
    int unsigned complete;
    int unsigned start;
    int unsigned apply;
    int unsigned end_cycle;
    int unsigned cycles_expected;
    int count_before;
    bit aborted_early;
    bit abort_ignored;
    bit either_order;
    bit units_abort;

    // Queue the job behind a running filler
    drain_log(entries);
    start_filler(job.tag ^ 16'h8000, what);
    stage_ctx_job(job);
    wr(A_JOB_PUSH, 32'h0);
    wr(A_IRQ_STATUS, 32'h7F);
    next_cycle(2);
    count_before = start_count;
    units_abort  = kind == END_ABORT && abort_offset >= int'(DECISION_LAG);
    if (units_abort) begin
      model_units = 1'b1;
      model_tag   = job.tag;
    end

    // Complete the filler, with the abort on its way
    apply = 0;
    fork
      if (kind == END_ABORT) begin
        axil_write(A_ABORT, 32'(job.tag), 4'hF, resp, abort_offset, abort_offset);
      end
      begin
        complete = cycle;
        pulse_writes_done();
      end
      if (kind == END_ABORT) begin
        wait_write_applied();
        apply = cycle;
      end
    join
    start = complete + 1;
    if (kind == END_ABORT) begin
      check(apply == start + abort_offset, $sformatf(
            "%s: abort applied in cycle %0d, start cycle %0d", what, apply, start));
    end

    // Resolve in the cycle after the start
    model_advance(start + 1);
    resolved = model_resolve(job);
    legal = model_legal(job, resolved);
    aborted_early = kind == END_ABORT && abort_offset >= 1 && abort_offset < int'(DECISION_LAG);
    abort_ignored = kind == END_ABORT && (abort_offset < 1 || (!legal && abort_offset >=
        int'(DECISION_LAG)));
    either_order = abort_ignored && !legal && abort_offset == int'(DECISION_LAG);
    if (abort_ignored && abort_offset < 1) begin
      expected.push_back(log_word(8, 0, 0, job.tag));
    end
    if (resolved.miss) begin
      expected.push_back(log_word(10, job.camera, 0, job.tag));
    end
    if (!legal && !aborted_early) begin
      expected.push_back(log_word(7, 0, 0, job.tag));
    end
    if (abort_ignored && abort_offset >= 1) begin
      expected.push_back(log_word(8, 0, 0, job.tag));
    end

    // Work out the completion
    if (aborted_early) begin
      end_cycle = start + abort_offset + 1;
      outcome   = 16'h0011;
    end else if (!legal) begin
      end_cycle = start + DECISION_LAG;
      outcome   = 16'h0021;
    end else begin
      wait_start(count_before, what);
      check(start_cycle == start + HANDOVER_LAG, $sformatf(
            "%s: passed to the units in cycle %0d, expected %0d",
            what,
            start_cycle,
            start + HANDOVER_LAG
            ));
      check(started_abort == (kind == END_ABORT && abort_offset == int'(DECISION_LAG)), {
            what, ": abort at the hand-over"});
      check_job_bus(job, resolved, what);
      outcome = 16'h0001;
      case (kind)
        END_READ_ERR: begin
          send_tile_event(ERR_READ, 5'd2, 5'd3);
          expected.push_back(log_word(1, 2, 3, job.tag));
          outcome |= 16'h0002;
        end
        END_CHECK_ERR: begin
          send_check_event(5'd4, 5'd1);
          expected.push_back(log_word(9, 4, 1, job.tag));
          outcome |= 16'h0002;
        end
        END_WRITE_ERR: begin
          send_wdma_event(ERR_WRITE, 5'd5, 5'd6);
          expected.push_back(log_word(2, 5, 6, job.tag));
          outcome |= 16'h0004;
        end
        END_WTIMEOUT: begin
          send_wdma_event(ERR_WTIMEOUT, 5'd7, 5'd8);
          expected.push_back(log_word(3, 7, 8, job.tag));
          outcome |= 16'h0008;
        end
        default: ;
      endcase
      if (units_abort) begin
        // The units see abort from the hand-over or from the cycle after the write
        end_cycle = start + UNIT_ABORT_LAG +
            (abort_offset == int'(DECISION_LAG) ? HANDOVER_LAG : abort_offset + 1);
        while (cycle <= end_cycle) begin
          next_cycle();
        end
        outcome = 16'h0011;
      end else begin
        next_cycle(2);
        end_cycle = cycle;
        pulse_writes_done();
      end
    end
    if (resolved.miss) begin
      outcome |= 16'h0040;
    end
    cycles_expected = end_cycle - start;
    if (job.update) begin
      model_update(end_cycle, job, outcome[5:2] == 4'd0);
    end
    while (cycle <= end_cycle + 2) begin
      next_cycle();
    end

    // Check the completed job
    rd_check(A_LAST_STATUS, {job.tag, outcome}, {what, ": LAST_STATUS"});
    rd_check(A_LAST_CYCLES, cycles_expected, {what, ": LAST_CYCLES"});
    rd_check(A_STATUS, {29'd0, expected.size() != 0, 2'b00}, {what, ": idle"});
    irq_expected = 7'h01;
    irq_expected[IRQ_ERROR] = outcome[1] || outcome[2] || outcome[3] || outcome[5];
    irq_expected[IRQ_ABORTED] = outcome[4];
    irq_expected[IRQ_LOGGED] = expected.size() != 0;
    irq_expected[IRQ_WTIMEOUT] = outcome[3];
    irq_expected[IRQ_ABORT_IGNORED] = abort_ignored;
    rd_check(A_IRQ_STATUS, 32'(irq_expected), {what, ": IRQ_STATUS"});
    check_log(expected, what, either_order);
    model_units = 1'b0;
    units_idle  = 1'b1;
    wr(A_IRQ_STATUS, 32'h7F);
  endtask

  // Run a job and check the contexts after it
  task automatic run_and_check(input ctx_job_t job, input job_end_e kind, input string what,
                               input int abort_offset = 0);
    resolved_t resolved;
    bit legal;
    run_ctx_job(job, kind, abort_offset, what, resolved, legal);
    check_contexts(what);
  endtask

  // Four parameter sets, each refused while a queued or running job names it
  task automatic test_four_sets();
    logic [31:0] expected[$];
    logic [31:0] value;
    int pairs[3][2];
    $display("test: four parameter sets");
    model_reset();
    for (int set = 0; set < 4; set++) begin
      program_ctx_set(set, 64 + 32 * set, 48 + 16 * set, 2048 + 16 * set);
    end

    // Run a job on set 0 and queue jobs on sets 1 and 2
    begin
      int count_before;
      count_before = start_count;
      stage_job(16'h1000, 0);
      wr(A_JOB_PUSH, 32'h0);
      wait_start(count_before, "set 0 job");
      check(started_par.width == 13'd64, "set 0 job: shadow width of set 0");
    end
    stage_job(16'h1001, 1);
    wr(A_JOB_PUSH, 32'h0);
    stage_job(16'h1002, 2);
    wr(A_JOB_PUSH, 32'h0);
    for (int set = 0; set < 4; set++) begin
      wr(set_base(set) + P_STOP_THRESH, 32'h40 + 32'(set), set == 3 ? OKAY : SLVERR);
      rd_check(set_base(set) + P_STOP_THRESH, set == 3 ? 32'h43 : 32'h0, $sformatf(
               "sets 0 to 2 named: set %0d STOP_THRESH", set));
      if (set != 3) begin
        expected.push_back(log_word(5, set, 0, 0));
      end
    end
    check_log(expected, "sets 0 to 2 named");
    expected.delete();

    // Complete each job in turn and find its set writable
    for (int running = 1; running <= 2; running++) begin
      int count_before;
      count_before = start_count;
      pulse_writes_done();
      wait_start(count_before, $sformatf("set %0d job", running));
      check(started_par.width == 13'(64 + 32 * running), $sformatf(
            "set %0d job: shadow width %0d", running, started_par.width));
      for (int set = 0; set < 4; set++) begin
        bit named;
        named = set >= running && set <= 2;
        wr(set_base(set) + P_DIV_THRESH, 32'h50 + 32'(8 * running + set), named ? SLVERR : OKAY);
        rd(set_base(set) + P_DIV_THRESH, value);
        check(
            named ? value != 32'h50 + 32'(8 * running + set) : value == 32'h50 + 32'(8 * running + set
            ),
            $sformatf("set %0d job running: set %0d DIV_THRESH %08h", running, set, value));
        if (named) begin
          expected.push_back(log_word(5, set, 0, 0));
        end
      end
    end
    pulse_writes_done();
    next_cycle(2);
    for (int set = 0; set < 4; set++) begin
      wr(set_base(set) + P_DIV_THRESH, 32'h0);
    end
    check_log(expected, "sets named in turn");
    expected.delete();

    // Write a set around the start of the job that names it, and around the end of the one before
    // The write to the starting job's set is refused in every cycle. The write to the completing
    // job's set is applied from its completion cycle on.
    pairs = '{'{2, 3}, '{3, 1}, '{1, 0}};
    foreach (pairs[pair]) begin
      int first;
      int second;
      int start_hits;
      int completion_hits;
      first = pairs[pair][0];
      second = pairs[pair][1];
      start_hits = 0;
      completion_hits = 0;
      for (int target = 0; target < 2; target++) begin
        for (int offset = 0; offset < 5; offset++) begin
          logic [1:0] resp;
          int unsigned complete;
          int unsigned apply;
          int count_before;
          int set;
          string what;
          set = target == 0 ? second : first;
          what = $sformatf("sets %0d then %0d, write to set %0d, offset %0d", first, second, set,
                           offset);
          count_before = start_count;
          stage_job(16'h1010 + 16'(16 * pair + 8 * target + offset), first);
          wr(A_JOB_PUSH, 32'h0);
          wait_start(count_before, {what, ", first job"});
          stage_job(16'h1110 + 16'(16 * pair + 8 * target + offset), second);
          wr(A_JOB_PUSH, 32'h0);
          next_cycle(2);
          fork
            axil_write(set_base(set) + P_REJECT_THRESH, 32'h70 + 32'(offset), 4'hF, resp);
            begin
              next_cycle(offset);
              complete = cycle;
              pulse_writes_done();
            end
            begin
              wait_write_applied();
              apply = cycle;
            end
          join
          if (target == 0) begin
            check(resp === SLVERR, {what, ": refused"});
            expected.push_back(log_word(5, set, 0, 0));
            if (apply == complete + 1) begin
              start_hits++;
            end
          end else begin
            check(resp === (apply >= complete ? OKAY : SLVERR), $sformatf(
                  "%s: applied %0d cycles after the completion, resp %0d",
                  what,
                  int'(apply) - int'(complete),
                  resp
                  ));
            if (resp !== OKAY) begin
              expected.push_back(log_word(5, set, 0, 0));
            end
            if (apply == complete) begin
              completion_hits++;
            end
          end
          count_before = start_count;
          wait_start(count_before, {what, ", second job"});
          pulse_writes_done();
          next_cycle(2);
          wr(set_base(first) + P_REJECT_THRESH, 32'h0);
          wr(set_base(second) + P_REJECT_THRESH, 32'h0);
        end
      end
      check(start_hits > 0, $sformatf("sets %0d then %0d: a write in the start cycle", first, second
            ));
      check(completion_hits > 0, $sformatf(
            "sets %0d then %0d: a write in the completion cycle", first, second));
      check_log(expected, $sformatf("writes around the start of sets %0d then %0d", first, second));
      expected.delete();
    end
  endtask

  // Geometry of the context tests: set 0 is the base, set 3 runs the fillers
  task automatic program_ctx_sets();
    program_ctx_set(0, 64, 48, 1024);
    program_ctx_set(1, 96, 64, 1024);
    program_ctx_set(2, 128, 40, 2048);
    program_ctx_set(FILLER_SET, 64, 48, 512);
  endtask

  // Prior sources and the outcomes of a resolution
  task automatic test_ctx_resolve();
    ctx_job_t job;
    $display("test: prior resolution");
    model_reset();
    program_ctx_sets();
    check_contexts("after reset");

    // Resolve none, address and a miss of an invalid context
    job = make_job(16'h2000, 0, 0, PRIOR_NONE, 1'b0, 40'h20_0000_0000);
    run_and_check(job, END_DONE, "source none");
    job = make_job(16'h2001, 1, 1, PRIOR_ADDRESS, 1'b0, 40'h20_0000_0000, 40'h12_3456_7000);
    run_and_check(job, END_DONE, "source address");
    job = make_job(16'h2002, 0, 2, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
    run_and_check(job, END_DONE, "context miss, invalid");

    // Fill camera 2's context and hit it, with bit 17 set and a misaligned prior address
    job = make_job(16'h2003, 0, 2, PRIOR_NONE, 1'b1, 40'h31_0000_0100);
    run_and_check(job, END_DONE, "stream restart on camera 2");
    job = make_job(16'h2004, 0, 2, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000, 40'h00_0000_0008);
    job.address_bit = 1'b1;
    run_and_check(job, END_DONE, "context hit");

    // Miss by each geometry field
    program_ctx_set(0, 96, 48, 1024);
    job = make_job(16'h2005, 0, 2, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
    run_and_check(job, END_DONE, "context miss, width");
    program_ctx_set(0, 64, 64, 1024);
    job.tag = 16'h2006;
    run_and_check(job, END_DONE, "context miss, height");
    program_ctx_set(0, 64, 48, 1040);
    job.tag = 16'h2007;
    run_and_check(job, END_DONE, "context miss, flow stride");
    program_ctx_set(0, 64, 48, 1024);
    job.tag = 16'h2008;
    run_and_check(job, END_DONE, "context hit after the misses");

    // Miss on another camera beside a valid context
    job = make_job(16'h2009, 0, 3, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
    run_and_check(job, END_DONE, "context miss, other camera");

    // Resolve jobs with the check
    job = make_job(16'h200A, 0, 3, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
    job.fb = 1'b1;
    run_and_check(job, END_DONE, "check with a context miss, legal");
    job = make_job(16'h200B, 0, 2, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
    job.fb = 1'b1;
    run_and_check(job, END_DONE, "check with a context hit");
    job = make_job(16'h200C, 0, 2, PRIOR_NONE, 1'b0, 40'h20_0000_0000);
    job.fb = 1'b1;
    run_and_check(job, END_DONE, "check with source none, illegal");

    // Log the miss ahead of the same job's illegal entry
    program_ctx_set(0, 16, 48, 1024);
    job = make_job(16'h200D, 0, 1, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
    run_and_check(job, END_DONE, "context miss of an illegal job");
    program_ctx_set(0, 64, 48, 1024);

    // Log a refused register write ahead of a miss in the same cycle
    begin
      logic [31:0] expected[$];
      int resolution_hits;
      resolution_hits = 0;
      for (int delay = 0; delay < 4; delay++) begin
        logic [1:0] resp;
        int unsigned complete;
        int unsigned apply;
        int unsigned resolution;
        int count_before;
        string what;
        what = $sformatf("refused write and miss, delay %0d", delay);
        start_filler(16'hA010 + 16'(delay), what);
        job = make_job(16'h2010 + 16'(delay), 0, 3, PRIOR_CONTEXT, 1'b0, 40'h20_0000_0000);
        stage_ctx_job(job);
        wr(A_JOB_PUSH, 32'h0);
        next_cycle(2);
        count_before = start_count;
        fork
          axil_write(set_base(0) + P_STOP_THRESH, 32'h1, 4'hF, resp, delay, delay);
          begin
            complete = cycle;
            pulse_writes_done();
          end
          begin
            wait_write_applied();
            apply = cycle;
          end
        join
        resolution = complete + 2;
        check(resp === SLVERR, {what, ": write refused"});
        expected.delete();
        if (apply <= resolution) begin
          expected.push_back(log_word(5, 0, 0, 0));
          expected.push_back(log_word(10, 3, 0, job.tag));
        end else begin
          expected.push_back(log_word(10, 3, 0, job.tag));
          expected.push_back(log_word(5, 0, 0, 0));
        end
        if (apply == resolution) begin
          resolution_hits++;
        end
        wait_start(count_before, what);
        next_cycle(2);
        pulse_writes_done();
        next_cycle(3);
        rd_check(A_LAST_STATUS, {job.tag, 16'h0041}, {what, ": LAST_STATUS"});
        check_log(
            expected, $sformatf(
            "%s, applied %0d cycles after the resolution", what, int'(apply) - int'(resolution)));
      end
      check(resolution_hits > 0, "a refused write was applied in a resolution cycle");
    end
    check_contexts("after the resolution cases");
  endtask

  // Context update at each outcome
  task automatic test_ctx_update();
    ctx_job_t job;
    job_end_e kinds[5];
    int abort_offsets[8];
    logic [15:0] tag;
    $display("test: context update at completion");
    model_reset();
    program_ctx_sets();
    kinds = '{END_DONE, END_READ_ERR, END_CHECK_ERR, END_WRITE_ERR, END_WTIMEOUT};
    tag   = 16'h3000;

    // Update at every outcome of a legal job, then the same without the update bit
    for (int update = 1; update >= 0; update--) begin
      foreach (kinds[index]) begin
        int camera;
        camera = index % 4;
        job = make_job(tag, index % 3, camera, PRIOR_NONE, 1'b1, 40'h40_0000_0000 + 40'(tag) * 16);
        run_and_check(job, END_DONE, $sformatf("valid context for camera %0d", camera));
        tag++;
        job = make_job(
            tag,
            (index + 1) % 3,
            camera,
            index % 2 == 0 ? PRIOR_CONTEXT : PRIOR_NONE,
            update != 0,
            40'h41_0000_0000 + 40'(tag) * 16
        );
        run_and_check(job, kinds[index], $sformatf(
                      "outcome %s, update bit %0d, camera %0d", kinds[index].name(), update, camera
                      ));
        tag++;
      end
    end

    // Abort across the legality window
    abort_offsets = '{0, 1, 2, 5, 9, 10, 11, 20};
    foreach (abort_offsets[index]) begin
      for (int source = 0; source < 2; source++) begin
        job = make_job(tag, 0, 1, PRIOR_NONE, 1'b1, 40'h42_0000_0000);
        run_and_check(job, END_DONE, "valid context for camera 1");
        tag++;
        job = make_job(
            tag,
            0,
            1,
            source != 0 ? PRIOR_CONTEXT : PRIOR_NONE,
            1'b1,
            40'h43_0000_0000 + 40'(tag) * 16
        );
        run_and_check(job, END_ABORT, $sformatf(
                      "abort at start +%0d, source %s", abort_offsets[index], job.source.name()),
                      abort_offsets[index]);
        tag++;
      end
    end

    // Invalidate at every illegal job
    for (int rule = 0; rule < 8; rule++) begin
      string what;
      job = make_job(tag, 0, 3, PRIOR_NONE, 1'b1, 40'h44_0000_0000);
      run_and_check(job, END_DONE, "valid context for camera 3");
      tag++;
      job = make_job(tag, 0, 3, PRIOR_NONE, 1'b1, 40'h45_0000_0000);
      case (rule)
        0: begin
          program_ctx_set(0, 16, 48, 1024);
          what = "width below 32";
        end
        1: begin
          program_ctx_set(0, 64, 4097, 1024);
          what = "height above 4096";
        end
        2: begin
          program_ctx_set(0, 64, 48, 1032);
          what = "flow stride not a multiple of 16";
        end
        3: begin
          job.fb = 1'b1;
          what   = "check with source none";
        end
        4: begin
          job.out_base = 40'h45_0000_0008;
          what = "output base misaligned";
        end
        5: begin
          job.out_base = 40'hFF_FFFF_FF00;
          what = "output region past the top";
        end
        6: begin
          job.source = PRIOR_ADDRESS;
          job.prior_base = 40'h45_0000_0400;
          what = "address prior overlapping the output";
        end
        default: begin
          job.source = PRIOR_CONTEXT;
          job.out_base = 40'h44_0000_1000;
          what = "context prior overlapping the output";
        end
      endcase
      run_and_check(job, END_DONE, {"illegal job, ", what});
      tag++;
      program_ctx_sets();
    end
  endtask

  // Invalidation around the completion of a job and the start of the next of the same camera
  // The first job runs on camera 0 with or without the update bit and the second, queued behind
  // it, asks for camera 0's context. The invalidation is applied from a few cycles before the
  // first job's completion to a few cycles after the second job's resolution.
  task automatic test_ctx_invalidate();
    ctx_job_t first;
    ctx_job_t second;
    ctx_job_t job;
    int unsigned apply;
    int seen[int];
    logic [15:0] tag;
    $display("test: context invalidation");
    model_reset();
    program_ctx_sets();
    tag = 16'h4000;

    // Invalidate before a job that updates, then hit the update
    job = make_job(tag, 0, 1, PRIOR_NONE, 1'b1, 40'h50_0000_0000);
    run_and_check(job, END_DONE, "valid context for camera 1");
    tag++;
    invalidate_contexts(4'b0010, apply);
    check_contexts("invalidated camera 1");
    invalidate_contexts(4'b0000, apply);
    check_contexts("invalidation of no camera");
    job = make_job(tag, 0, 1, PRIOR_CONTEXT, 1'b1, 40'h51_0000_0000);
    run_and_check(job, END_DONE, "miss after the invalidation, update");
    tag++;
    job = make_job(tag, 0, 1, PRIOR_CONTEXT, 1'b0, 40'h52_0000_0000);
    run_and_check(job, END_DONE, "hit of the update after the invalidation");
    tag++;

    // Sweep the invalidation around the hand-over between two jobs of camera 0
    for (int update = 1; update >= 0; update--) begin
      for (int step = 0; step < 10; step++) begin
        logic [31:0] expected[$];
        logic [1:0] resp;
        resolved_t resolved;
        int unsigned complete;
        int unsigned start;
        int count_before;
        int pulse_delay;
        int write_delay;
        int relative;
        string what;
        pulse_delay = step < 5 ? 4 - step : 0;
        write_delay = step < 5 ? 0 : step - 4;

        // Leave camera 0 valid with camera 2 valid beside it
        job = make_job(tag, 0, 0, PRIOR_NONE, 1'b1, 40'h53_0000_0000 + 40'(tag) * 16);
        run_and_check(job, END_DONE, "valid context for camera 0");
        tag++;
        job = make_job(tag, 1, 2, PRIOR_NONE, 1'b1, 40'h54_0000_0000);
        run_and_check(job, END_DONE, "valid context for camera 2");
        tag++;

        // Run the first job and queue the second
        first  = make_job(tag, 0, 0, PRIOR_NONE, update != 0, 40'h55_0000_0000 + 40'(tag) * 16);
        second = make_job(tag + 16'd1, 0, 0, PRIOR_CONTEXT, step % 2 == 0, 40'h56_0000_0000);
        tag += 2;
        drain_log(expected);
        expected.delete();
        stage_ctx_job(first);
        count_before = start_count;
        wr(A_JOB_PUSH, 32'h0);
        wait_start(count_before, "first job");
        stage_ctx_job(second);
        wr(A_JOB_PUSH, 32'h0);
        next_cycle(2);
        count_before = start_count;

        // Complete the first job with the invalidation on its way
        fork
          begin
            next_cycle(pulse_delay);
            complete = cycle;
            pulse_writes_done();
          end
          axil_write(A_CTX_INVALIDATE, 32'h5, 4'hF, resp, write_delay, write_delay);
          begin
            wait_write_applied();
            apply = cycle;
          end
        join
        relative = int'(apply) - int'(complete);
        seen[relative] = 1;
        what =
            $sformatf("update %0d, invalidation %0d cycles after the completion", update, relative);
        check(resp === OKAY, {what, ": CTX_INVALIDATE answered OKAY"});
        if (first.update) begin
          model_update(complete, first, 1'b1);
        end
        model_invalidate(apply, 4'b0101);
        start = complete + 1;
        model_advance(start + 1);
        resolved = model_resolve(second);
        if (resolved.miss) begin
          expected.push_back(log_word(10, 0, 0, second.tag));
        end

        // Check the second job's prior and run it out
        wait_start(count_before, what);
        check(start_cycle == start + HANDOVER_LAG, $sformatf(
              "%s: passed to the units in cycle %0d, expected %0d",
              what,
              start_cycle,
              start + HANDOVER_LAG
              ));
        check_job_bus(second, resolved, what);
        next_cycle(2);
        if (second.update) begin
          model_update(cycle, second, 1'b1);
        end
        pulse_writes_done();
        next_cycle(3);
        rd_check(A_LAST_STATUS, {second.tag, resolved.miss ? 16'h0041 : 16'h0001}, {
                 what, ": LAST_STATUS"});
        check_log(expected, what);
        check_contexts(what);
      end
    end
    for (int relative = 0; relative <= 2; relative++) begin
      check(seen.exists(relative), $sformatf(
            "an invalidation applied %0d cycles after a completion", relative));
    end
    check(seen.exists(-1) && seen.exists(3), "invalidations while each job runs");
  endtask

  // Overlapping, touching and wrapping regions on both prior sources
  typedef struct {
    longint unsigned prior;
    longint unsigned out;
  } base_pair_t;

  task automatic test_ctx_regions();
    int geometries[5][3];
    logic [15:0] tag;
    $display("test: prior and output regions");
    model_reset();
    program_ctx_sets();
    tag = 16'h5000;
    geometries = '{
        '{64, 48, 1024},
        '{1920, 1080, 15360},
        '{4096, 4096, 24'hFF_FFF0},
        '{32, 4096, 24'h10_0000},
        '{32, 4096, 24'h10_0010}
    };
    foreach (geometries[shape]) begin
      longint unsigned extent;
      longint unsigned low;
      base_pair_t pairs[$];
      program_ctx_set(0, geometries[shape][0], geometries[shape][1], geometries[shape][2]);
      extent = region_end('0, 0);
      low = 64'h1_0000_0000 - 64'h100;

      // Pair prior and output bases around each other, 2^32 and 2^40
      pairs.push_back('{extent, 0});
      pairs.push_back('{extent - 16, 0});
      pairs.push_back('{0, 0});
      pairs.push_back('{0, extent});
      pairs.push_back('{0, extent - 16});
      pairs.push_back('{low + extent, low});
      pairs.push_back('{low + extent - 16, low});
      pairs.push_back('{low, low + extent});
      pairs.push_back('{low, low + extent - 16});
      if (extent <= low) begin
        pairs.push_back('{low - extent, low});
        pairs.push_back('{low - extent + 16, low});
      end
      pairs.push_back('{64'h1_0000_0000 - extent, 64'h1_0000_0000});
      pairs.push_back('{ADDRESS_TOP - extent, 0});
      pairs.push_back('{ADDRESS_TOP - extent + 16, 0});
      pairs.push_back('{0, ADDRESS_TOP - extent});
      pairs.push_back('{0, ADDRESS_TOP - extent + 16});
      pairs.push_back('{ADDRESS_TOP - extent, ADDRESS_TOP - 2 * extent});
      pairs.push_back('{ADDRESS_TOP - 2 * extent, ADDRESS_TOP - extent - 16});
      pairs.push_back('{64'hFF_FFF0_0000, 0});
      pairs.push_back('{ADDRESS_TOP - 16, 64'h100});

      foreach (pairs[index]) begin
        ctx_job_t job;
        resolved_t resolved;
        bit legal;
        string what;
        logic [39:0] prior_base;
        logic [39:0] out_base;
        if (pairs[index].prior >= ADDRESS_TOP || pairs[index].out >= ADDRESS_TOP) begin
          continue;
        end
        prior_base = 40'(pairs[index].prior);
        out_base = 40'(pairs[index].out);
        what = $sformatf(
            "%0dx%0d stride %0d, prior %010h, output %010h",
            geometries[shape][0],
            geometries[shape][1],
            geometries[shape][2],
            prior_base,
            out_base
        );

        // Take the prior from the job's address
        job = make_job(tag, 0, 1, PRIOR_ADDRESS, 1'b0, out_base, prior_base);
        run_ctx_job(job, END_DONE, 0, {what, ", address"}, resolved, legal);
        tag++;

        // Take it from a context that a job wrote there
        if (region_end(prior_base, 0) <= ADDRESS_TOP) begin
          job = make_job(tag, 0, 2, PRIOR_NONE, 1'b1, prior_base);
          run_ctx_job(job, END_DONE, 0, {what, ", context written"}, resolved, legal);
          check(legal, {what, ": context job legal"});
          tag++;
          job = make_job(tag, 0, 2, PRIOR_CONTEXT, 1'b0, out_base);
          run_ctx_job(job, END_DONE, 0, {what, ", context"}, resolved, legal);
          check(!resolved.miss, {what, ": context hit"});
          tag++;
        end
      end
    end
    check_contexts("after the region sweep");
  endtask

  // Flush with jobs of every camera queued, then reset between jobs
  task automatic test_ctx_flush_reset();
    ctx_job_t job;
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] done_before;
    int count_before;
    $display("test: contexts across flush and reset");
    model_reset();
    program_ctx_sets();
    for (int camera = 0; camera < 4; camera++) begin
      job = make_job(
          16'h6000 + 16'(camera),
          camera % 3,
          camera,
          PRIOR_NONE,
          1'b1,
          40'h60_0000_0000 + 40'(camera) * 40'h100_0000
      );
      run_and_check(job, END_DONE, $sformatf("valid context for camera %0d", camera));
    end

    // Flush queued jobs of every camera
    rd(A_DONE_COUNT, done_before);
    start_filler(16'h6010, "flush");
    for (int camera = 0; camera < 4; camera++) begin
      job = make_job(16'h6020 + 16'(camera), camera % 3, camera, PRIOR_CONTEXT, 1'b1,
                     40'h61_0000_0000);
      stage_ctx_job(job);
      wr(A_JOB_PUSH, 32'h0);
    end
    rd_check_mask(A_STATUS, {7'd0, 5'd4, 4'b0001}, 32'h0000_FFFF, "four cameras queued");
    wr(A_QUEUE_FLUSH, 32'h1);
    count_before = start_count;
    pulse_writes_done();
    next_cycle(HANDOVER_WAIT + 4);
    check(start_count == count_before, "no job after the flush");
    rd_check(A_STATUS, 32'h0, "idle after the flush");
    rd_check(A_DONE_COUNT, done_before + 32'd1, "flushed jobs never complete");
    check_contexts("after the flush");

    // Leave every set off its reset values and a job of camera 1 running
    for (int set = 0; set < 4; set++) begin
      wr(set_base(set) + P_WTIMEOUT, 32'h100 + 32'(set));
      wr(set_base(set) + P_FB_ALPHA, 32'h1234);
    end
    job = make_job(16'h6030, 1, 1, PRIOR_CONTEXT, 1'b1, 40'h62_0000_0000);
    stage_ctx_job(job);
    count_before = start_count;
    wr(A_JOB_PUSH, 32'h0);
    wait_start(count_before, "job of camera 1 before the reset");
    check(started_job.prior_en, "job of camera 1 before the reset: context hit");

    // Reset with a read of a valid context and an invalidation presented for the first cycle
    apply_reset(2);
    model_reset();
    awvalid = 1'b1;
    awaddr  = A_CTX_INVALIDATE;
    wvalid  = 1'b1;
    wdata   = 32'hF;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = ctx_base(1) + C_STATE;
    #1;
    check(awready && wready && arready, "context access ready in the first cycle after reset");
    next_cycle();
    model_invalidate(cycle - 1, 4'hF);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    #1;
    while (!(bvalid && rvalid)) begin
      next_cycle();
      #1;
    end
    check(bresp == OKAY && rresp == OKAY && rdata == 32'h0, $sformatf(
          "first-cycle invalidation %0d and context read %0d %08h", bresp, rresp, rdata));
    next_cycle();
    bready = 1'b0;
    rready = 1'b0;

    // Find every context invalid and zero and every set at its reset values
    check_contexts("after reset");
    for (int set = 0; set < 4; set++) begin
      for (int index = 0; index < PAR_COUNT; index++) begin
        rd_check(set_base(set) + 12'(4 * index), PAR_RESET[index], $sformatf(
                 "after reset: set %0d register %02h", set, 4 * index));
      end
    end
    for (int camera = 0; camera < 4; camera++) begin
      for (int offset = 'h18; offset <= 'h1C; offset += 4) begin
        axil_read(ctx_base(camera) + 12'(offset), data, resp);
        check(resp === SLVERR && data === 32'h0, $sformatf(
              "context %0d offset %02h unmapped: resp %0d data %08h", camera, offset, resp, data));
        wr(ctx_base(camera) + 12'(offset), 32'hFFFF_FFFF, SLVERR);
      end
      for (int offset = 0; offset < 'h18; offset += 4) begin
        wr(ctx_base(camera) + 12'(offset), 32'hFFFF_FFFF);
      end
    end
    check_contexts("after writes to the read-only context registers");

    // Miss on the first context job after reset
    program_ctx_sets();
    job = make_job(16'h6040, 0, 1, PRIOR_CONTEXT, 1'b1, 40'h63_0000_0000);
    run_and_check(job, END_DONE, "first context job after reset");

    // Reset between jobs with camera 1 valid again
    apply_reset(2);
    model_reset();
    check_contexts("after a reset between jobs");
    program_ctx_sets();
    job = make_job(16'h6041, 0, 1, PRIOR_CONTEXT, 1'b0, 40'h64_0000_0000);
    run_and_check(job, END_DONE, "first context job after a reset between jobs");
  endtask

  initial begin
    logic [31:0] entries[$];
    $display("dof_csr_tb: start");
    apply_reset(4);
    test_reset_values();
    test_read_write();
    test_handshakes();
    apply_reset(2);
    test_queue();
    apply_reset(2);
    test_legality();
    apply_reset(2);
    test_param_sets();
    apply_reset(2);
    test_completion();
    apply_reset(2);
    test_abort();
    apply_reset(2);
    test_abort_start();
    apply_reset(2);
    test_flush();
    apply_reset(2);
    test_errlog();
    apply_reset(2);
    test_irq();
    apply_reset(2);
    test_fb_params();
    apply_reset(2);
    test_check_events();
    apply_reset(2);
    test_abort_offsets();
    apply_reset(2);
    test_reset_traffic();
    apply_reset(2);
    test_four_sets();
    apply_reset(2);
    test_ctx_resolve();
    apply_reset(2);
    test_ctx_update();
    apply_reset(2);
    test_ctx_invalidate();
    apply_reset(2);
    test_ctx_regions();
    apply_reset(2);
    test_ctx_flush_reset();
    next_cycle(4);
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
