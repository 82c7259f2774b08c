// Dandiya-OFE top-level testbench

module dof_tb;

  import dof_pkg::*;
  import "DPI-C" function int dof_tb_error_count();
  import "DPI-C" function void dof_tb_set_error_limit(input int limit);

  localparam int unsigned RESET_CYCLES = 16;
  localparam longint unsigned WATCHDOG_DEFAULT = 20_000_000;
  localparam longint unsigned HEARTBEAT_CYCLES = 1_000_000;
  localparam int ERROR_LIMIT = 200;
  localparam logic [AXIL_DATA_W-1:0] STATUS_IDLE_MASK = 32'h0000_01F1;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #1250ps clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // AXI4 manager
  // The size, burst, cache and protection fields are checked by the bound port checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [  AXI_LEN_W-1:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [   AXI_ID_W-1:0] m_axi_rid;
  logic [ AXI_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [  AXI_LEN_W-1:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI4-Lite subordinate
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [            2:0] s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [            3:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [            2:0] s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   irq;

  dof_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  dof_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  dof_tb_axil_drv u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // Design probes
  // These are the only internal signals of the design that the testbench reads. A pass runs from
  // its start pulse to the report of its sink: the record former on L0, the coarse flow array on
  // L1 and L2, the residual sum on a measurement pass.
  logic pass_start;
  logic pass_sink_done;
  logic pass_coarse_done;
  logic pass_meas_done;
  pass_t pass_info;
  logic read_command;
  rd_cmd_t read_command_data;
  logic bank_offer;
  logic bank_taken;
  tile_desc_t bank_desc;
  tile_desc_t pass_desc;

  assign pass_start = dut.u_lvl.pass.start;
  assign pass_sink_done = dut.u_lvl.pass.sink_done;
  assign pass_coarse_done = dut.u_lvl.pass.coarse_done;
  assign pass_meas_done = dut.u_lvl.pass.meas_valid;
  assign pass_info = dut.u_lvl.pass.pass;
  assign read_command = dut.rd_cmd.valid && dut.rd_cmd.ready;
  assign read_command_data = dut.rd_cmd.data;
  assign bank_offer = dut.bank.valid;
  assign bank_taken = dut.bank.valid && dut.bank.ready;
  assign bank_desc = dut.bank.desc;
  assign pass_desc = dut.u_lvl.pass.desc;

  // Check results
  int unsigned passed = 0;
  int unsigned failed = 0;
  string folder = "";
  string current_text = "";
  int line_number = 0;
  bit finished = 1'b0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[%0d] PASS %s", cycle, what);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
    $fflush();
  endfunction

  // Pass measurement
  // Every pass is timed per level. PASS_CYCLES arms the limit on L0 passes, which counts the
  // passes that start after it.
  bit pass_watch = 1'b0;
  longint unsigned pass_limit = 0;
  longint unsigned pass_max;
  int unsigned pass_count;
  longint unsigned level_max[LEVELS];
  int unsigned level_count[LEVELS];
  longint unsigned measure_max;
  int unsigned measure_count;
  bit pass_open;
  bit pass_open_watched;
  pass_t pass_open_info;
  longint unsigned pass_open_start;

  // Pass identity as a PASSES file lists it
  // An omega of -1 in an expected entry matches any omega.
  typedef struct {
    int unsigned tag;
    int unsigned tx;
    int unsigned ty;
    int unsigned level;
    int unsigned kind;
    int unsigned warp;
    int omega;
  } pass_entry_t;

  pass_entry_t pass_seen[$];

  // Pass log
  // Each finished pass goes to pass_times.txt in the case folder with its job, tile and the bus
  // conditions seen while it ran. Write beats during an L0 pass belong to earlier tiles, because a
  // tile drains only after its own last pass.
  int pass_file = 0;
  int unsigned tile_levels[longint unsigned];
  int unsigned level_passes[longint unsigned];
  tile_desc_t pass_open_desc;
  int unsigned pass_open_levels;
  int unsigned pass_open_number;
  int unsigned pass_open_wready;
  int unsigned pass_open_read_latency;
  longint unsigned pass_write_beats;
  longint unsigned pass_write_stalls;
  longint unsigned pass_write_last;
  longint unsigned pass_held;
  int unsigned pass_prior_reads;
  longint unsigned worst_length;
  string worst_text;

  initial begin
    pass_max = 0;
    pass_count = 0;
    measure_max = 0;
    measure_count = 0;
    pass_open = 1'b0;
    pass_open_watched = 1'b0;
    pass_open_start = 0;
    worst_length = 0;
    worst_text = "";
    for (int level = 0; level < LEVELS; level++) begin
      level_max[level]   = 0;
      level_count[level] = 0;
    end
  end

  function automatic pass_entry_t pass_entry(input pass_t info, input tile_desc_t desc);
    pass_entry_t entry;
    entry.tag = 32'(desc.tag);
    entry.tx = 32'(desc.tx);
    entry.ty = 32'(desc.ty);
    entry.level = 32'(info.level);
    entry.kind = 32'(info.kind);
    entry.warp = 32'(info.warp);
    entry.omega = int'(info.omega);
    return entry;
  endfunction

  function automatic string pass_text(input pass_entry_t entry);
    string omega_text;
    omega_text = entry.omega < 0 ? "-" : $sformatf("%0d", entry.omega);
    return $sformatf(
        "%0h %0d %0d %0d %0d %0d %s",
        entry.tag,
        entry.tx,
        entry.ty,
        entry.level,
        entry.kind,
        entry.warp,
        omega_text
    );
  endfunction

  function automatic bit pass_match(input pass_entry_t seen, input pass_entry_t expected);
    return seen.tag == expected.tag && seen.tx == expected.tx && seen.ty == expected.ty &&
        seen.level == expected.level && seen.kind == expected.kind &&
        seen.warp == expected.warp && (expected.omega < 0 || seen.omega == expected.omega);
  endfunction

  function automatic longint unsigned job_tile_key(input tile_desc_t desc);
    return {38'd0, desc.tag, desc.tx, desc.ty};
  endfunction

  function automatic longint unsigned pass_key(input tile_desc_t desc, input int unsigned level);
    return {30'd0, desc.tag, desc.tx, desc.ty, 8'(level)};
  endfunction

  // Log one finished pass and keep the longest L0 pass
  function automatic void log_pass(input longint unsigned length);
    string line;
    line = {
      $sformatf(
          "tag %0h tile %0d,%0d first_tile %0d levels %0d",
          pass_open_desc.tag,
          pass_open_desc.tx,
          pass_open_desc.ty,
          pass_open_desc.first_tile,
          pass_open_levels
      ),
      $sformatf(
          " level %0d kind %0d pass %0d omega %0d start %0d cycles %0d",
          pass_open_info.level,
          pass_open_info.kind,
          pass_open_number,
          pass_open_info.omega,
          pass_open_start,
          length
      ),
      $sformatf(
          " wready %0d read_latency %0d write_beats %0d write_stalls %0d write_last %0d",
          pass_open_wready,
          pass_open_read_latency,
          pass_write_beats,
          pass_write_stalls,
          pass_write_last
      ),
      $sformatf(" response_held %0d prior_reads %0d", pass_held, pass_prior_reads)
    };
    $display("[%0d] pass ends: %s", cycle, line);
    if (pass_file != 0) begin
      $fdisplay(pass_file, "%s", line);
      $fflush(pass_file);
    end
    if (pass_open_info.level == 2'd0 && pass_open_info.kind != PASS_MEASURE &&
        length > worst_length) begin
      worst_length = length;
      worst_text = $sformatf(
          "tag %0h tile %0d,%0d levels %0d pass %0d wready %0d",
          pass_open_desc.tag,
          pass_open_desc.tx,
          pass_open_desc.ty,
          pass_open_levels,
          pass_open_number,
          pass_open_wready
      );
    end
  endfunction

  always @(posedge clk) begin
    longint unsigned length;
    longint unsigned key;
    bit ended;
    if (!rst_n) begin
      pass_open = 1'b0;
    end else begin
      // Close the open pass at its sink's report
      if (pass_open_info.kind == PASS_MEASURE) begin
        ended = pass_meas_done;
      end else if (pass_open_info.level == 2'd0) begin
        ended = pass_sink_done;
      end else begin
        ended = pass_coarse_done;
      end

      // Note the bus conditions while a pass runs
      if (pass_open) begin
        if (m_axi_wvalid && m_axi_wready) begin
          pass_write_beats++;
          pass_write_last = cycle - pass_open_start;
        end
        if (m_axi_wvalid && !m_axi_wready) begin
          pass_write_stalls++;
        end
        if (u_mem.response_held) begin
          pass_held++;
        end
        if (read_command && read_command_data.stream == STREAM_PRIOR) begin
          pass_prior_reads++;
        end
        if (u_mem.wready_pct < pass_open_wready) begin
          pass_open_wready = u_mem.wready_pct;
        end
        if (u_mem.read_latency_max > pass_open_read_latency) begin
          pass_open_read_latency = u_mem.read_latency_max;
        end
      end

      if (pass_open && ended) begin
        length = cycle - pass_open_start;
        log_pass(length);
        if (pass_open_info.kind == PASS_MEASURE) begin
          measure_count++;
          measure_max = length > measure_max ? length : measure_max;
        end else begin
          level_count[pass_open_info.level]++;
          if (length > level_max[pass_open_info.level]) begin
            level_max[pass_open_info.level] = length;
          end
          if (pass_open_watched && pass_open_info.level == 2'd0) begin
            pass_count++;
            pass_max = length > pass_max ? length : pass_max;
          end
        end
        pass_open = 1'b0;
      end

      // Open the next pass and log its level, kind, warp and omega
      if (pass_start) begin
        $display("[%0d] pass starts at level %0d, kind %0d, index %0d, warp %0d, omega %0d", cycle,
                 pass_info.level, pass_info.kind, pass_info.pass_index, pass_info.warp,
                 pass_info.omega);
        pass_seen.push_back(pass_entry(pass_info, pass_desc));
        pass_open = 1'b1;
        pass_open_watched = pass_watch;
        pass_open_info = pass_info;
        pass_open_start = cycle;

        // Count the pass within its tile and level
        pass_open_desc = pass_desc;
        key = job_tile_key(pass_desc);
        if (!tile_levels.exists(key) || tile_levels[key] < 32'(pass_info.level) + 1) begin
          tile_levels[key] = 32'(pass_info.level) + 1;
        end
        pass_open_levels = tile_levels[key];
        key = pass_key(pass_desc, 32'(pass_info.level));
        if (pass_info.kind != PASS_MEASURE) begin
          level_passes[key] = level_passes.exists(key) ? level_passes[key] + 1 : 1;
        end
        pass_open_number = level_passes.exists(key) ? level_passes[key] : 0;
        pass_open_wready = u_mem.wready_pct;
        pass_open_read_latency = u_mem.read_latency_max;
        pass_write_beats = 0;
        pass_write_stalls = 0;
        pass_write_last = 0;
        pass_held = 0;
        pass_prior_reads = 0;
      end
    end
  end

  // Tile and loader measurement
  // A tile's solve is timed from one bank hand-over to the next within a job. The loader is timed
  // from the first read command of a tile to the first cycle its bank is offered.
  longint unsigned tile_max;
  longint unsigned tile_total;
  int unsigned tile_count;
  longint unsigned tile_last;
  bit tile_last_valid;
  longint unsigned load_max;
  longint unsigned load_total;
  int unsigned load_count;
  longint unsigned load_start[int unsigned];
  bit offer_open;

  initial begin
    tile_max = 0;
    tile_total = 0;
    tile_count = 0;
    tile_last = 0;
    tile_last_valid = 1'b0;
    load_max = 0;
    load_total = 0;
    load_count = 0;
    offer_open = 1'b0;
  end

  function automatic int unsigned tile_key(input logic [TILE_X_W-1:0] tx,
                                           input logic [TILE_Y_W-1:0] ty);
    return {22'd0, tx, ty};
  endfunction

  always @(posedge clk) begin
    int unsigned key;
    longint unsigned length;
    if (!rst_n) begin
      tile_last_valid = 1'b0;
      offer_open = 1'b0;
      load_start.delete();
    end else begin
      // Note the first read command of each tile
      if (read_command) begin
        key = tile_key(read_command_data.tx, read_command_data.ty);
        if (!load_start.exists(key)) begin
          load_start[key] = cycle;
        end
      end

      // Time the loader at the first cycle of an offer
      if (bank_offer && !offer_open) begin
        key = tile_key(bank_desc.tx, bank_desc.ty);
        if (load_start.exists(key)) begin
          length = cycle - load_start[key];
          load_count++;
          load_total += length;
          load_max = length > load_max ? length : load_max;
          load_start.delete(key);
        end
      end
      offer_open = bank_offer && !bank_taken;

      // Time the solver between hand-overs of one job
      if (bank_taken) begin
        if (tile_last_valid && !bank_desc.first_tile) begin
          length = cycle - tile_last;
          tile_count++;
          tile_total += length;
          tile_max = length > tile_max ? length : tile_max;
        end
        tile_last = cycle;
        tile_last_valid = 1'b1;
      end
    end
  end

  // Expected pass sequence
  pass_entry_t pass_expected[$];
  bit pass_expect_on = 1'b0;
  string pass_expect_file = "";

  // Read a PASSES file, failing a check on every line it cannot read
  function automatic bit load_passes(input string path);
    int fd;
    int line = 0;
    int fields;
    string text;
    string omega_text;
    pass_entry_t entry;
    bit ok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      line++;
      text   = strip(text);
      fields = token_count(text);
      if (fields == 0) begin
        continue;
      end
      ok = fields == 7 && $sscanf(
          text,
          "%h %d %d %d %d %d %s",
          entry.tag,
          entry.tx,
          entry.ty,
          entry.level,
          entry.kind,
          entry.warp,
          omega_text
      ) == 7;
      if (ok && omega_text == "-") begin
        entry.omega = -1;
      end else if (ok) begin
        ok = $sscanf(omega_text, "%d", entry.omega) == 1 && entry.omega >= 0 && entry.omega <= 3;
      end
      if (!ok) begin
        text = $sformatf("PASSES %s line %0d not understood: %s", pass_expect_file, line, text);
        check(1'b0, text);
        continue;
      end
      pass_expected.push_back(entry);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Compare the passes in order and list the first few that differ
  function automatic void check_passes();
    int count;
    int differ = 0;
    bit paired;
    count = pass_seen.size() > pass_expected.size() ? pass_seen.size() : pass_expected.size();
    for (int i = 0; i < count; i++) begin
      paired = i < pass_seen.size() && i < pass_expected.size();
      if (paired && pass_match(pass_seen[i], pass_expected[i])) begin
        continue;
      end
      if (differ < 8) begin
        $display("  pass %0d: expected (tag tx ty level kind warp omega) %s, seen %s", i,
                 i < pass_expected.size() ? pass_text(pass_expected[i]) : "none",
                 i < pass_seen.size() ? pass_text(pass_seen[i]) : "none");
      end
      differ++;
    end
    check(differ == 0 && pass_expected.size() != 0, $sformatf(
          "PASSES %s: %0d passes seen, %0d expected, %0d differ",
          pass_expect_file,
          pass_seen.size(),
          pass_expected.size(),
          differ
          ));
  endfunction

  // Dump a strided region of memory as address and data lines
  function automatic bit dump_region(input string path, input logic [AXI_ADDR_W-1:0] base,
                                     input int unsigned rows, input int unsigned row_bytes,
                                     input logic [AXI_ADDR_W-1:0] stride);
    int fd;
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] last;
    logic [AXI_ADDR_W-5:0] index;
    logic [AXI_STRB_W-1:0] strobe;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      return 1'b0;
    end
    for (int unsigned row = 0; row < rows; row++) begin
      first = (base + AXI_ADDR_W'(row) * stride) >> 4;
      last  = (base + AXI_ADDR_W'(row) * stride + AXI_ADDR_W'(row_bytes) - 1) >> 4;
      for (logic [AXI_ADDR_W-1:0] beat = first; beat <= last; beat++) begin
        index  = u_mem.beat_index(beat << 4, 0);
        strobe = u_mem.written.exists(index) ? u_mem.written[index] : '0;
        $fwrite(fd, "%010h %032h %04h\n", beat << 4, u_mem.peek(index), strobe);
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Cycle spans and write-free ranges
  longint unsigned span_begin[string];
  string traffic_name = "";
  int traffic_file = 0;
  logic [AXI_ADDR_W-1:0] nowrite_low[$];
  logic [AXI_ADDR_W-1:0] nowrite_high[$];

  // Read lead of a push
  // The cycle in which the register port accepts a push address, and the first cycle after it
  // in which the block presents a read address.
  longint unsigned push_cycle = 0;
  longint unsigned first_read_cycle = 0;
  bit push_seen = 1'b0;
  bit first_read_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && s_axil_awvalid && s_axil_awready &&
        s_axil_awaddr[AXIL_ADDR_W-1:2] == REG_JOB_PUSH[AXIL_ADDR_W-1:2]) begin
      push_cycle <= cycle;
      push_seen <= 1'b1;
      first_read_seen <= 1'b0;
    end else if (rst_n && push_seen && m_axi_arvalid && !first_read_seen) begin
      first_read_cycle <= cycle;
      first_read_seen  <= 1'b1;
    end
  end

  // First register access after a reset
  // The cycle in which rst_n rose and the cycle of the first address handshake on either register
  // channel after it.
  longint unsigned reset_release = 0;
  longint unsigned first_access = 0;
  bit first_access_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !first_access_seen &&
        ((s_axil_awvalid && s_axil_awready) || (s_axil_arvalid && s_axil_arready))) begin
      first_access_seen = 1'b1;
      first_access = cycle;
    end
  end

  // Push the staged job and have ABORT accepted a given number of cycles after the push
  // Both writes present address and data together. The returned cycles are those of the push
  // address and data and of the abort address and data.
  task automatic push_abort(input longint unsigned offset, input logic [AXIL_DATA_W-1:0] data,
                            output logic [1:0] resp[2], output longint unsigned taken[4]);
    longint unsigned response_taken[2];
    u_axil.begin_access();
    fork
      begin
        u_axil.send_write_address(REG_JOB_PUSH, taken[0]);
        while (u_axil.cycle < taken[0] + offset) @(negedge clk);
        u_axil.send_write_address(REG_ABORT, taken[2]);
      end
      begin
        u_axil.send_write_data(32'h1, 4'hF, taken[1]);
        while (u_axil.cycle < taken[1] + offset) @(negedge clk);
        u_axil.send_write_data(data, 4'hF, taken[3]);
      end
      begin
        u_axil.take_write_response(0, resp[0], response_taken[0]);
        u_axil.take_write_response(0, resp[1], response_taken[1]);
      end
    join
    u_axil.writes += 2;
  endtask

  // Completion timing
  // An illegal job pushed to the idle block completes exactly ten cycles after its start, so the
  // cycles from its push to irq hold the register write latency and the irq delay. Together with
  // the cycles from the release of a held write response to irq they place a CTX_INVALIDATE write
  // in a chosen cycle relative to the completion of a job whose last response is held. Both
  // assume that every register write takes the same cycles from acceptance to effect.
  localparam logic [AXIL_ADDR_W-1:0] CONTEXT_INVALIDATE = 12'h034;
  localparam longint unsigned ILLEGAL_CYCLES = 10;
  localparam int unsigned HELD_SETTLE = 256;

  longint unsigned push_to_irq = 0;
  longint unsigned release_to_irq = 0;
  bit push_timed = 1'b0;
  bit release_timed = 1'b0;
  bit irq_armed = 1'b0;
  bit irq_risen = 1'b0;
  longint unsigned irq_rise = 0;

  // Note the first cycle with irq high once armed
  always @(posedge clk) begin
    if (rst_n && irq_armed && !irq_risen && irq) begin
      irq_risen = 1'b1;
      irq_rise  = cycle;
    end
  end

  function automatic bit arm_irq();
    irq_armed = 1'b1;
    irq_risen = 1'b0;
    return !irq;
  endfunction

  task automatic wait_irq_rise(input longint unsigned limit);
    longint unsigned start = cycle;
    while (!irq_risen && cycle - start < limit) @(negedge clk);
    irq_armed = 1'b0;
  endtask

  // Present a write with its address and data together in a given cycle
  task automatic write_in_cycle(input logic [AXIL_ADDR_W-1:0] addr,
                                input logic [AXIL_DATA_W-1:0] data, input longint unsigned at,
                                output logic [1:0] resp, output longint unsigned taken[2]);
    longint unsigned response_taken;
    u_axil.begin_access();
    while (u_axil.cycle < at) @(negedge clk);
    fork
      u_axil.send_write_address(addr, taken[0]);
      u_axil.send_write_data(data, 4'hF, taken[1]);
      u_axil.take_write_response(0, resp, response_taken);
    join
    u_axil.writes++;
  endtask

  // Wait until the held write response is the last transaction, then let the units settle
  task automatic wait_held(input longint unsigned limit, output bit held);
    longint unsigned start = cycle;
    while (!(u_mem.response_held && u_mem.write_outstanding == 1 && u_mem.read_outstanding == 0) &&
           cycle - start < limit) begin
      @(negedge clk);
    end
    held = u_mem.response_held && u_mem.write_outstanding == 1 && u_mem.read_outstanding == 0;
    repeat (HELD_SETTLE) @(negedge clk);
  endtask

  // Abort timed to a pass start
  // The gap from the report of one pass to the start of the next at the level, which must be the
  // same for every pair of passes up to pass count - 1, is taken for the gap ahead of pass count,
  // so the target must follow two passes of its own level. An abort acts from the cycle after it
  // is applied, in which STATUS bit 1 rises, and that cycle is placed the gap after the report of
  // pass count - 1. Any pass start after that report fails: one before the abort acts means the
  // plan missed, and one in or after that cycle means the abort did not hold it back.
  typedef struct {
    bit ok;
    string problem;
    longint unsigned gap;
    longint unsigned gap_report;
    longint unsigned gap_start;
    longint unsigned report;
    longint unsigned acting;
    longint unsigned taken[2];
    logic [1:0] resp;
    int unsigned late_starts;
    longint unsigned first_late;
    bit irq_low;
  } pass_abort_t;

  task automatic abort_at_pass_start(input int unsigned level, input int unsigned count,
                                     input logic [AXIL_DATA_W-1:0] tag,
                                     input longint unsigned limit, output pass_abort_t plan);
    longint unsigned start = cycle;
    longint unsigned last_report = 0;
    int unsigned seen = 0;
    bit open = 1'b0;
    bit reported = 1'b0;
    bit ended;

    plan.ok = 1'b0;
    plan.problem = "";
    plan.gap = 0;
    plan.gap_report = 0;
    plan.gap_start = 0;
    plan.acting = 0;
    plan.taken = '{0, 0};
    plan.resp = AXI_RESP_OKAY;
    plan.late_starts = 0;
    plan.first_late = 0;
    plan.irq_low = arm_irq();
    if (count < 3) begin
      plan.problem = "needs two passes of the level before the target";
    end

    // Follow the passes of the level up to the report of pass count - 1
    while (plan.problem == "" && !reported) begin
      @(negedge clk);
      ended = level == 0 ? pass_sink_done : pass_coarse_done;
      if (open && ended) begin
        open = 1'b0;
        last_report = cycle;
        reported = seen == count - 1;
      end
      if (pass_start && reported) begin
        plan.late_starts++;
        plan.first_late = cycle;
      end else if (pass_start && pass_info.kind != PASS_MEASURE && 32'(pass_info.level) == level) begin
        if (open) begin
          plan.problem = $sformatf("pass %0d started before pass %0d reported", seen + 1, seen);
        end
        seen++;
        open = 1'b1;
        if (32'(pass_info.pass_index) != seen) begin
          plan.problem =
              $sformatf("pass %0d of the line has index %0d", seen, pass_info.pass_index);
        end
        if (seen == 2) begin
          plan.gap = cycle - last_report;
        end else if (seen > 2 && cycle - last_report != plan.gap) begin
          plan.problem = $sformatf(
              "a gap of %0d cycles before pass %0d and of %0d before pass 2",
              cycle - last_report,
              seen,
              plan.gap
          );
        end
        plan.gap_report = last_report;
        plan.gap_start  = cycle;
      end else if (pass_start && seen != 0) begin
        plan.problem = $sformatf("a level %0d pass started after pass %0d", pass_info.level, seen);
      end
      if (irq_risen) begin
        plan.problem = $sformatf("the job completed after %0d passes", seen);
      end else if (cycle - start >= limit) begin
        plan.problem = $sformatf("%0d passes seen within the limit", seen);
      end
    end
    plan.report = last_report;

    // Leave two cycles from the handshake, which can meet the report, to the abort acting
    if (plan.problem == "" && plan.gap < 2) begin
      plan.problem = $sformatf("a gap of %0d cycles leaves no room for the write", plan.gap);
    end

    if (plan.problem == "") begin
      plan.acting = plan.report + plan.gap;
      fork
        write_in_cycle(REG_ABORT, tag, plan.acting - 2, plan.resp, plan.taken);
        begin
          while (!irq_risen && cycle - plan.report < limit) begin
            @(negedge clk);
            if (pass_start && plan.late_starts++ == 0) begin
              plan.first_late = cycle;
            end
          end
        end
      join
      plan.ok = 1'b1;
    end
    wait_irq_rise(limit);
  endtask

  // Responses with another ID
  // The design issues ID 0 only, so a nonzero rid or bid is one the memory model chose.
  bit other_ids_asked = 1'b0;
  int unsigned other_read_ids = 0;
  int unsigned other_write_ids = 0;

  always @(posedge clk) begin
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid != '0) begin
      other_read_ids++;
    end
    if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bid != '0) begin
      other_write_ids++;
    end
  end

  // PROGRESS watch
  // Each phase pushes the staged job and reads PROGRESS back to back until irq rises. The first
  // read is accepted with the push, so it returns the value from before the job, and the reads
  // after it start phase cycles late. With as many phases as cycles from one read to the next, the
  // phases together read every cycle of the job, provided the job runs the same way in each. The
  // handshakes of the manager port are hashed with their cycle in every phase to show that it does.
  localparam logic [AXIL_DATA_W-1:0] PROGRESS_FIELDS = 32'h00F3_1F1F;
  localparam int unsigned PROGRESS_SHOWN = 16;
  localparam int unsigned PROGRESS_IRQ_SETTLE = 16;

  typedef struct {
    int unsigned phase;
    longint unsigned offset;
    longint unsigned cycle;
    longint unsigned latency;
    logic [AXIL_DATA_W-1:0] value;
  } progress_read_t;

  bit port_hash_on = 1'b0;
  longint unsigned port_hash_origin = 0;
  longint unsigned port_hash = 0;

  function automatic longint unsigned hash_step(input longint unsigned hash,
                                                input longint unsigned value);
    return (hash ^ value) * 64'h0000_0100_0000_01B3;
  endfunction

  function automatic longint unsigned hash_event(input longint unsigned hash,
                                                 input longint unsigned kind,
                                                 input longint unsigned value);
    return hash_step(hash_step(hash_step(hash, kind), cycle - port_hash_origin), value);
  endfunction

  always @(posedge clk) begin
    if (rst_n && port_hash_on) begin
      if (m_axi_arvalid && m_axi_arready) begin
        port_hash = hash_event(port_hash, 1, 64'(m_axi_araddr));
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        port_hash = hash_event(port_hash, 2, 0);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        port_hash = hash_event(port_hash, 3, 64'(m_axi_awaddr));
      end
      if (m_axi_wvalid && m_axi_wready) begin
        port_hash = hash_event(port_hash, 4, 64'(m_axi_wstrb));
      end
      if (m_axi_bvalid && m_axi_bready) begin
        port_hash = hash_event(port_hash, 5, 0);
      end
    end
  end

  function automatic string progress_text(input logic [AXIL_DATA_W-1:0] value);
    return $sformatf("%08h (tile %0d,%0d L%0d pass %0d)", value, value[4:0], value[12:8],
                     value[17:16], value[23:20]);
  endfunction

  // Find what is wrong with a change of PROGRESS, or return an empty string
  // A job start is a change from the value left before the job.
  function automatic string progress_problem(input logic [AXIL_DATA_W-1:0] previous,
                                             input logic [AXIL_DATA_W-1:0] current,
                                             input int unsigned coarsest, input bit job_start);
    int unsigned level = 32'(current[17:16]);
    int unsigned pass = 32'(current[23:20]);
    int unsigned level_before = 32'(previous[17:16]);
    int unsigned pass_before = 32'(previous[23:20]);
    bit same_tile = current[12:8] == previous[12:8] && current[4:0] == previous[4:0];
    if ((current & ~PROGRESS_FIELDS) != '0) begin
      return "a bit outside the fields is set";
    end
    if (level > coarsest) begin
      return $sformatf("L%0d is coarser than the job's coarsest level L%0d", level, coarsest);
    end
    if (pass == 0 && level != coarsest) begin
      return "pass 0, the prior measurement, below the coarsest level";
    end
    if (job_start && (current[12:8] != '0 || current[4:0] != '0 || level != coarsest || pass > 1)) begin
      return $sformatf("the job does not start at tile 0,0 L%0d pass 0 or 1", coarsest);
    end
    if (job_start) begin
      return "";
    end
    if (!same_tile && (level != coarsest || pass > 1)) begin
      return $sformatf("a new tile does not start at L%0d pass 0 or 1", coarsest);
    end
    if (same_tile && level > level_before) begin
      return $sformatf("the level rises from L%0d to L%0d", level_before, level);
    end
    if (same_tile && level == level_before && pass < pass_before) begin
      return $sformatf("the pass falls from %0d to %0d at L%0d", pass_before, pass, level);
    end
    return "";
  endfunction

  // Walk a sequence of reads and print every value that breaks the schedule
  // With job_start set the first read holds the value from before the job.
  function automatic int unsigned progress_walk(input progress_read_t reads[$], input string label,
                                                input int unsigned coarsest, input bit job_start,
                                                output int unsigned level_changes,
                                                output int unsigned tile_changes);
    int unsigned faults = 0;
    bit started = !job_start;
    progress_read_t last;
    string problem;
    level_changes = 0;
    tile_changes  = 0;
    if (reads.size() == 0) begin
      return 0;
    end
    last = reads[0];
    foreach (reads[i]) begin
      if (reads[i].value == last.value) begin
        continue;
      end
      problem = progress_problem(last.value, reads[i].value, coarsest, !started);
      if (started && (reads[i].value[12:8] != last.value[12:8] ||
                      reads[i].value[4:0] != last.value[4:0])) begin
        tile_changes++;
      end else if (started && reads[i].value[17:16] != last.value[17:16]) begin
        level_changes++;
      end
      if (problem != "") begin
        faults++;
        if (faults <= PROGRESS_SHOWN) begin
          $display("  %s: push + %0d (phase %0d, cycle %0d) reads %s after %s at push + %0d (phase %0d, cycle %0d): %s",
                   label, reads[i].offset, reads[i].phase, reads[i].cycle,
                   progress_text(reads[i].value), progress_text(last.value), last.offset,
                   last.phase, last.cycle, problem);
        end
      end
      started = 1'b1;
      last = reads[i];
    end
    if (faults > PROGRESS_SHOWN) begin
      $display("  %s: %0d more values break the schedule", label, faults - PROGRESS_SHOWN);
    end
    return faults;
  endfunction

  task automatic progress_watch(input int unsigned phases, input int unsigned levels,
                                input longint unsigned limit);
    progress_read_t reads[$];
    progress_read_t phase_reads[$];
    progress_read_t merged[$];
    progress_read_t entry;
    longint unsigned hashes[$];
    logic [AXIL_DATA_W-1:0] durations[$];
    logic [AXIL_DATA_W-1:0] first_value;
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] duration;
    logic [1:0] resp;
    logic [1:0] push_resp;
    logic [1:0] clear_resp;
    logic [1:0] duration_resp;
    longint unsigned push_taken[2];
    longint unsigned response_taken;
    longint unsigned address_taken;
    longint unsigned data_taken;
    longint unsigned origin;
    longint unsigned start_offset;
    longint unsigned window_begin;
    longint unsigned window_end;
    longint unsigned latency;
    longint unsigned period;
    longint unsigned phase_begin;
    longint unsigned phase_end;
    bit seen[];
    progress_read_t slot[];
    int unsigned coarsest;
    int unsigned faults;
    int unsigned level_changes;
    int unsigned tile_changes;
    int unsigned bad_responses;
    int unsigned conflicts;
    int unsigned missing;
    int unsigned latencies;
    int unsigned span;
    int unsigned index;
    bit irq_low;
    bit ran;
    bit changed;

    coarsest = levels == 0 ? 0 : levels - 1;
    window_begin = 0;
    window_end = '1;
    latency = 0;
    period = 0;
    latencies = 0;
    for (int unsigned phase = 0; phase < phases; phase++) begin
      // Clear the completion of the previous phase
      clear_resp = AXI_RESP_OKAY;
      if (phase != 0) begin
        u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF, clear_resp);
      end
      for (int unsigned i = 0; i < PROGRESS_IRQ_SETTLE && irq; i++) @(negedge clk);
      irq_low = arm_irq();

      // Push the job and read PROGRESS in the same cycle
      phase_reads.delete();
      bad_responses = 0;
      u_axil.begin_access();
      origin = cycle;
      port_hash = 0;
      port_hash_origin = origin;
      port_hash_on = 1'b1;
      fork
        u_axil.send_write_address(REG_JOB_PUSH, push_taken[0]);
        u_axil.send_write_data(32'h1, 4'hF, push_taken[1]);
        u_axil.take_write_response(0, push_resp, response_taken);
        u_axil.read_timed(REG_PROGRESS, data, resp, address_taken, data_taken);
      join
      u_axil.writes++;
      entry = '{phase, address_taken - origin, address_taken, data_taken - address_taken, data};
      phase_reads.push_back(entry);
      bad_responses += 32'(resp != AXI_RESP_OKAY);

      // Shift the phase and read back to back until the job completes
      repeat (phase) @(negedge clk);
      while (!irq_risen && cycle - origin < limit) begin
        u_axil.read_timed(REG_PROGRESS, data, resp, address_taken, data_taken);
        bad_responses += 32'(resp != AXI_RESP_OKAY);
        if (!irq_risen || address_taken < irq_rise) begin
          entry = '{phase, address_taken - origin, address_taken, data_taken - address_taken, data};
          phase_reads.push_back(entry);
        end
      end
      ran = irq_risen;
      irq_armed = 1'b0;
      port_hash_on = 1'b0;
      hashes.push_back(port_hash);
      u_axil.read(REG_LAST_CYCLES, duration, duration_resp);
      durations.push_back(duration);

      // Note the latency and the period, and where this phase's job values begin and end
      first_value = phase_reads[0].value;
      start_offset = '1;
      if (phase == 0) begin
        latency = phase_reads[0].latency;
        period  = phase_reads.size() > 2 ? phase_reads[2].offset - phase_reads[1].offset : 0;
      end
      foreach (phase_reads[i]) begin
        latencies += 32'(phase_reads[i].latency != latency);
        if (start_offset == '1 && phase_reads[i].value != first_value) begin
          start_offset = phase_reads[i].offset;
        end
      end
      phase_begin = phase_reads.size() > 1 ? phase_reads[1].offset : 0;
      phase_end = phase_reads[$].offset;
      window_begin = start_offset > window_begin ? start_offset : window_begin;
      window_end = phase_end < window_end ? phase_end : window_end;
      foreach (phase_reads[i]) begin
        if (phase_reads[i].offset >= start_offset) begin
          reads.push_back(phase_reads[i]);
        end
      end

      check(
          irq_low && clear_resp == AXI_RESP_OKAY && push_resp == AXI_RESP_OKAY &&
            push_taken[0] == origin && push_taken[1] == origin &&
            phase_reads[0].offset == 0 && bad_responses == 0 && ran &&
            duration_resp == AXI_RESP_OKAY,
          $sformatf(
          "PROGRESS_WATCH phase %0d: push resp %0d at push + %0d and %0d, first read at push + %0d, %0d reads from push + %0d to %0d, %0d not OKAY, irq low before %0d, %0s, LAST_CYCLES %0d",
          phase,
          push_resp,
          push_taken[0] - origin,
          push_taken[1] - origin,
          phase_reads[0].offset,
          phase_reads.size(),
          phase_begin,
          phase_end,
          bad_responses,
          irq_low,
          ran ? $sformatf(
              "irq at push + %0d", irq_rise - origin
          ) : $sformatf(
              "no irq within %0d cycles", limit
          ),
          duration
          ));
      faults = progress_walk(phase_reads, $sformatf("PROGRESS_WATCH phase %0d", phase), coarsest,
                             1'b1, level_changes, tile_changes);
      check(faults == 0 && level_changes != 0 && tile_changes != 0, $sformatf(
            "PROGRESS_WATCH phase %0d: %0d values break the schedule, %0d level and %0d tile changes",
            phase,
            faults,
            level_changes,
            tile_changes
            ));
    end

    // Lay the phases' reads over one another by their cycle after the push
    changed = 1'b0;
    foreach (hashes[i]) begin
      changed = changed || hashes[i] != hashes[0] || durations[i] != durations[0];
    end
    conflicts = 0;
    missing = 0;
    if (window_end > window_begin && window_end != '1) begin
      span = 32'(window_end - window_begin + 1);
      seen = new[span];
      slot = new[span];
      foreach (reads[i]) begin
        entry = reads[i];
        if (entry.offset < window_begin || entry.offset > window_end) begin
          continue;
        end
        index = 32'(entry.offset - window_begin);
        if (seen[index] && slot[index].value != entry.value) begin
          conflicts++;
        end
        seen[index] = 1'b1;
        slot[index] = entry;
      end
      foreach (seen[i]) begin
        if (!seen[i]) begin
          if (missing < PROGRESS_SHOWN) begin
            $display("  PROGRESS_WATCH: no phase reads push + %0d", window_begin + 64'(i));
          end
          missing++;
        end else begin
          merged.push_back(slot[i]);
        end
      end
    end
    $display("MEASURE progress_read_period %0d", period);
    check(!changed && latencies == 0 && conflicts == 0 && missing == 0 && merged.size() != 0,
          $sformatf(
          "PROGRESS_WATCH: %0d phases, read every %0d cycles with data %0d cycles after the address (%0d reads otherwise), %0s, push + %0d to %0d read with %0d cycles missing and %0d read twice with different values",
          phases,
          period,
          latency,
          latencies,
          changed ? "the manager port or LAST_CYCLES differs between phases" :
              "the same manager port handshakes and LAST_CYCLES in every phase",
          window_begin,
          window_end,
          missing,
          conflicts
          ));
    faults = progress_walk(merged, "PROGRESS_WATCH every cycle", coarsest, 1'b0, level_changes,
                           tile_changes);
    check(faults == 0 && level_changes != 0 && tile_changes != 0 && merged.size() != 0, $sformatf(
          "PROGRESS_WATCH every cycle: %0d cycles, %0d values break the schedule, %0d level and %0d tile changes",
          merged.size(),
          faults,
          level_changes,
          tile_changes
          ));
  endtask

  // Summary
  function automatic void finish_run();
    int errors;
    longint unsigned bytes;
    if (finished) begin
      return;
    end
    finished = 1'b1;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (level_count[level] != 0) begin
        $display("MEASURE l%0d_pass max %0d", level, level_max[level]);
      end
    end
    if (worst_length != 0) begin
      $display("MEASURE l0_pass worst %0d %s", worst_length, worst_text);
    end
    if (measure_count != 0) begin
      $display("MEASURE measure_pass max %0d", measure_max);
    end
    if (tile_count != 0) begin
      $display("MEASURE tile max %0d", tile_max);
      $display("MEASURE tile mean %0d", tile_total / tile_count);
    end
    if (load_count != 0) begin
      $display("MEASURE load max %0d", load_max);
      $display("MEASURE load mean %0d", load_total / load_count);
    end
    if (pass_watch) begin
      if (pass_count == 0) begin
        check(1'b0, "PASS_CYCLES: no complete L0 pass was seen");
      end else begin
        check(pass_max <= pass_limit, $sformatf(
              "PASS_CYCLES: %0d L0 passes, longest %0d cycles, limit %0d",
              pass_count,
              pass_max,
              pass_limit
              ));
      end
    end
    if (pass_expect_on) begin
      check_passes();
    end
    if (other_ids_asked) begin
      check(other_read_ids != 0 && other_write_ids != 0, $sformatf(
            "OTHER_IDS: %0d read bursts and %0d write responses with an ID other than 0",
            other_read_ids,
            other_write_ids
            ));
    end
    foreach (nowrite_low[i]) begin
      bytes = u_mem.written_bytes(nowrite_low[i], nowrite_high[i]);
      check(bytes == 0, $sformatf(
            "NOWRITE %010h %010h: %0d bytes written", nowrite_low[i], nowrite_high[i], bytes));
    end
    errors = dof_tb_error_count();
    if (errors != 0) begin
      failed += errors;
      $display("[%0d] FAIL %0d assertion failures", cycle, errors);
    end
    $display("axi memory: %0d read bursts, %0d write bursts, peak outstanding %0d read %0d write",
             u_mem.read_bursts, u_mem.write_bursts, u_mem.read_outstanding_peak,
             u_mem.write_outstanding_peak);
    if (pass_file != 0) begin
      $fclose(pass_file);
    end
    if (traffic_file != 0) begin
      $fclose(traffic_file);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endfunction

  // Register responses in reset
  // Each reset cycle after the first reset edge is counted, so a response held before the reset
  // may still show in the cycle that ends with that edge.
  int unsigned reset_cycles = 0;
  int unsigned reset_response_errors = 0;
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_edge_seen) begin
      reset_cycles++;
      if (s_axil_bresp != AXI_RESP_OKAY || s_axil_rresp != AXI_RESP_OKAY) begin
        reset_response_errors++;
        $display("[%0d] bresp %0d and rresp %0d in reset", cycle, s_axil_bresp, s_axil_rresp);
      end
    end
    reset_edge_seen <= !rst_n;
  end

  // Watchdog and heartbeat
  longint unsigned watchdog = WATCHDOG_DEFAULT;

  always @(posedge clk) begin
    if (cycle >= watchdog && !finished) begin
      check(1'b0, $sformatf(
            "watchdog expired after %0d cycles at line %0d: %s", cycle, line_number, current_text));
      finish_run();
    end
    if (cycle != 0 && cycle % HEARTBEAT_CYCLES == 0) begin
      $display("[%0d] running line %0d, %0d read and %0d write bursts outstanding", cycle,
               line_number, u_mem.read_outstanding, u_mem.write_outstanding);
      $fflush();
    end
  end

  // Scenario helpers
  function automatic string resolve(input string name);
    if (name.len() != 0 && name[0] == "/") begin
      return name;
    end
    return {folder, "/", name};
  endfunction

  function automatic int token_count(input string text);
    int count = 0;
    bit in_token = 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t") begin
        in_token = 1'b0;
      end else if (!in_token) begin
        in_token = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic string strip(input string text);
    int stop = text.len();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "#") begin
        stop = i;
        break;
      end
    end
    while (stop > 0 && (text[stop-1] == " " || text[stop-1] == "\t" || text[stop-1] == "\n" ||
                        text[stop-1] == 8'd13)) begin
      stop--;
    end
    return text.substr(0, stop - 1);
  endfunction

  task automatic wait_idle(input longint unsigned limit);
    longint unsigned start = cycle;
    logic [AXIL_DATA_W-1:0] status;
    logic [1:0] resp;
    bit idle = 1'b0;
    bit answered = 1'b1;
    string state;
    while (!idle && cycle - start <= limit) begin
      u_axil.read(REG_STATUS, status, resp);
      answered = answered && resp == AXI_RESP_OKAY;
      idle = (status & STATUS_IDLE_MASK) == '0;
    end
    state = idle ? "idle" : "still busy";
    check(idle && answered, $sformatf(
          "WAIT_IDLE %0d: %s after %0d cycles (STATUS %08h)", limit, state, cycle - start, status));
    check(u_mem.read_outstanding == 0 && u_mem.write_outstanding == 0, $sformatf(
          "WAIT_IDLE: %0d read and %0d write bursts outstanding at idle",
          u_mem.read_outstanding,
          u_mem.write_outstanding
          ));
  endtask

  // Check a response left offered for a following reset
  function automatic void check_held_response(input string access, input string channel,
                                              input logic valid, input logic [1:0] resp,
                                              input logic [31:0] expected);
    check(valid && resp == 2'(expected), $sformatf(
          "%s: %svalid %0d %sresp %0d held, expected resp %0d",
          access,
          channel,
          valid,
          channel,
          resp,
          expected
          ));
  endfunction

  // Wait up to a limit for irq to reach a level
  task automatic wait_irq(input string line, input longint unsigned level,
                          input longint unsigned limit);
    longint unsigned start = cycle;
    while (64'(irq) != level && cycle - start < limit) begin
      @(negedge clk);
    end
    check(64'(irq) == level, $sformatf("%s: irq %0d after %0d cycles", line, irq, cycle - start));
  endtask

  // Execute one scenario line
  task automatic execute(input string text, output bit at_end);
    string command;
    string name;
    int fields;
    int needed;
    int most;
    longint unsigned first;
    longint unsigned second;
    longint unsigned values[7];
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ADDR_W-1:0] addr_high;
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] expected;
    logic [AXIL_DATA_W-1:0] mask;
    logic [31:0] resp_expected;
    logic [1:0] resp;
    logic [3:0] strobe;
    logic [AXIL_DATA_W-1:0] read_data;
    logic [1:0] read_resp;
    logic [AXIL_ADDR_W-1:0] pair_addr[2];
    logic [AXIL_DATA_W-1:0] pair_data[2];
    logic [AXIL_DATA_W-1:0] pair_read[2];
    logic [1:0] pair_resp[2];
    longint unsigned taken[3];
    longint unsigned taken_four[4];
    longint unsigned read_taken[2];
    longint unsigned start;
    longint unsigned traffic[5];
    int unsigned bursts[2];
    bit traffic_ok;
    string traffic_text;
    int count;
    int records;
    longint unsigned taken_two[2];
    longint unsigned release_cycle;
    longint unsigned write_cycle;
    longint lead;
    int offset;
    bit held;
    bit irq_low;
    pass_abort_t pass_abort;

    at_end = 1'b0;
    needed = 1;
    most   = 0;
    fields = token_count(text);
    if (fields == 0) begin
      return;
    end
    void'($sscanf(text, "%s", command));
    $display("[%0d] line %0d: %s", cycle, line_number, text);
    $fflush();

    case (command)
      "SEED": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        u_mem.set_seed(32'(first));
        u_axil.set_seed(32'(first));
      end

      "AXI": begin
        needed = 8;
        void'($sscanf(
            text,
            "%s %d %d %d %d %d %d %d",
            command,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6]
        ));
        if (fields == 8) begin
          u_mem.set_timing(32'(values[0]), 32'(values[1]), 32'(values[2]), 32'(values[3]),
                           32'(values[4]), 32'(values[5]), 32'(values[6]));
        end
      end

      "MEM": begin
        needed = 2;
        void'($sscanf(text, "%s %s", command, name));
        if (fields == 2) begin
          count = u_mem.load_image(resolve(name));
          if (count < 0) begin
            check(1'b0, {"MEM cannot open ", resolve(name)});
          end else begin
            $display("[%0d] loaded %0d beats from %s", cycle, count, name);
          end
        end
      end

      "RDERR": begin
        needed = 3;
        void'($sscanf(text, "%s %d %h", command, first, second));
        u_mem.add_read_error(32'(first), 2'(second));
      end

      "RDERR_ADDR": begin
        needed = 2;
        void'($sscanf(text, "%s %h", command, addr));
        u_mem.add_read_error_address(addr);
      end

      "RDERR_COVER": begin
        needed = 2;
        most   = 4;
        second = 64'(AXI_RESP_SLVERR);
        first  = 0;
        void'($sscanf(text, "%s %h %h %d", command, addr, second, first));
        u_mem.add_read_error_cover(addr, 2'(second), 32'(first));
      end

      "WRERR": begin
        needed = 3;
        void'($sscanf(text, "%s %d %h", command, first, second));
        u_mem.add_write_error(32'(first), 2'(second));
      end

      "WRERR_COVER": begin
        needed = 3;
        void'($sscanf(text, "%s %h %h", command, addr, second));
        u_mem.add_write_error_cover(addr, 2'(second));
      end

      "WRHOLD": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        u_mem.hold_write_response(32'(first));
      end

      "WRHOLD_FILL": begin
        needed = 5;
        void'($sscanf(text, "%s %h %d %d %h", command, addr, first, second, addr_high));
        if (fields == 5) begin
          u_mem.hold_write_response_at_fill(addr, 32'(first), 32'(second), addr_high);
        end
      end

      "WRRELEASE": begin
        u_mem.release_write_response();
      end

      "OTHER_IDS": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        u_mem.set_other_ids(first != 0);
        other_ids_asked = other_ids_asked || first != 0;
      end

      "W": begin
        needed = 4;
        resp_expected = 0;
        strobe = 4'hF;
        if (fields == 3) begin
          void'($sscanf(text, "%s %h %h", command, addr, data));
          fields = 4;
        end else if (fields == 5) begin
          void'($sscanf(text, "%s %h %h %h %h", command, addr, data, resp_expected, strobe));
          fields = 4;
        end else begin
          void'($sscanf(text, "%s %h %h %h", command, addr, data, resp_expected));
        end
        if (fields == 4) begin
          u_axil.write(AXIL_ADDR_W'(addr), data, strobe, resp);
          check(resp == 2'(resp_expected), $sformatf(
                "W %03h %08h strobe %h: resp %0d, expected %0d",
                addr,
                data,
                strobe,
                resp,
                resp_expected
                ));
        end
      end

      "R": begin
        needed = 4;
        void'($sscanf(text, "%s %h %h %h", command, addr, expected, mask));
        if (fields == 4) begin
          u_axil.read(AXIL_ADDR_W'(addr), data, resp);
          check((data & mask) == expected && resp == AXI_RESP_OKAY, $sformatf(
                "R %03h: read %08h resp %0d, expected %08h under mask %08h",
                addr,
                data,
                resp,
                expected,
                mask
                ));
        end
      end

      "RE": begin
        needed = 3;
        most   = 4;
        if (fields == 4) begin
          void'($sscanf(text, "%s %h %h %h", command, addr, resp_expected, expected));
          u_axil.read(AXIL_ADDR_W'(addr), data, resp);
          check(resp == 2'(resp_expected) && data == expected, $sformatf(
                "RE %03h: resp %0d data %08h, expected resp %0d data %08h",
                addr,
                resp,
                data,
                resp_expected,
                expected
                ));
        end else if (fields == 3) begin
          void'($sscanf(text, "%s %h %h", command, addr, resp_expected));
          u_axil.read(AXIL_ADDR_W'(addr), data, resp);
          check(resp == 2'(resp_expected), $sformatf(
                "RE %03h: resp %0d, expected %0d (data %08h)", addr, resp, resp_expected, data));
        end
      end

      "WRITE_AND_READ": begin
        needed = 5;
        void'($sscanf(text, "%s %h %h %h %h", command, addr, data, addr_high, expected));
        if (fields == 5) begin
          u_axil.write_and_read(AXIL_ADDR_W'(addr), data, AXIL_ADDR_W'(addr_high), resp, read_data,
                                read_resp, taken);
          check(taken[0] == taken[1] && taken[1] == taken[2], $sformatf(
                "WRITE_AND_READ: write address, write data and read address accepted in cycles %0d, %0d and %0d",
                taken[0],
                taken[1],
                taken[2]
                ));
          check(resp == AXI_RESP_OKAY && read_resp == AXI_RESP_OKAY && read_data == expected,
                $sformatf(
                "WRITE_AND_READ W %03h %08h, R %03h: write resp %0d, read %08h resp %0d, expected %08h",
                addr,
                data,
                addr_high,
                resp,
                read_data,
                read_resp,
                expected
                ));
        end
      end

      "WRITE_PAIR", "READ_PAIR": begin
        needed = 6;
        void'($sscanf(
            text,
            "%s %h %h %h %h %d",
            command,
            pair_addr[0],
            pair_data[0],
            pair_addr[1],
            pair_data[1],
            first
        ));
        if (fields == 6 && command == "WRITE_PAIR") begin
          u_axil.write_pair(pair_addr, pair_data, 32'(first), pair_resp, taken);
          check(pair_resp[0] == AXI_RESP_OKAY && pair_resp[1] == AXI_RESP_OKAY, $sformatf(
                "WRITE_PAIR %03h, %03h: resp %0d and %0d",
                pair_addr[0],
                pair_addr[1],
                pair_resp[0],
                pair_resp[1]
                ));
          check(taken[1] > taken[0] && taken[2] > taken[0], $sformatf(
                "WRITE_PAIR: first response taken in cycle %0d, second address and data accepted in %0d and %0d",
                taken[0],
                taken[1],
                taken[2]
                ));
        end else if (fields == 6) begin
          u_axil.read_pair(pair_addr, 32'(first), pair_read, pair_resp, read_taken);
          check(
              pair_resp[0] == AXI_RESP_OKAY && pair_resp[1] == AXI_RESP_OKAY &&
                pair_read[0] == pair_data[0] && pair_read[1] == pair_data[1],
              $sformatf(
              "READ_PAIR %03h, %03h: read %08h and %08h resp %0d and %0d, expected %08h and %08h",
              pair_addr[0],
              pair_addr[1],
              pair_read[0],
              pair_read[1],
              pair_resp[0],
              pair_resp[1],
              pair_data[0],
              pair_data[1]
              ));
          check(read_taken[1] > read_taken[0], $sformatf(
                "READ_PAIR: first data taken in cycle %0d, second address accepted in %0d",
                read_taken[0],
                read_taken[1]
                ));
        end
      end

      "WRITE_REPEAT": begin
        needed = 5;
        void'($sscanf(text, "%s %d %h %h %h", command, first, addr, data, resp_expected));
        if (fields == 5) begin
          count = 0;
          repeat (32'(first)) begin
            u_axil.write(AXIL_ADDR_W'(addr), data, 4'hF, resp);
            count += int'(resp != 2'(resp_expected));
          end
          check(count == 0, $sformatf(
                "WRITE_REPEAT %0d x W %03h %08h: %0d responses other than %0d",
                first,
                addr,
                data,
                count,
                resp_expected
                ));
        end
      end

      "WRITE_ADDRESS_ONLY", "WRITE_DATA_ONLY": begin
        needed = 2;
        void'($sscanf(text, "%s %h", command, addr));
        if (fields == 2) begin
          if (command == "WRITE_ADDRESS_ONLY") begin
            u_axil.write_address_only(AXIL_ADDR_W'(addr), taken[0]);
          end else begin
            u_axil.write_data_only(AXIL_DATA_W'(addr), taken[0]);
          end
          repeat (4) @(negedge clk);
          check(!s_axil_bvalid, $sformatf(
                "%s %08h: accepted in cycle %0d, no response %0d cycles later",
                command,
                addr,
                taken[0],
                cycle - taken[0]
                ));
        end
      end

      "WRITE_UNANSWERED": begin
        needed = 4;
        void'($sscanf(text, "%s %h %h %h", command, addr, data, resp_expected));
        if (fields == 4) begin
          u_axil.write_unanswered(AXIL_ADDR_W'(addr), data);
          check_held_response($sformatf("WRITE_UNANSWERED %03h %08h", addr, data), "b",
                              s_axil_bvalid, s_axil_bresp, resp_expected);
        end
      end

      "READ_UNANSWERED": begin
        needed = 3;
        void'($sscanf(text, "%s %h %h", command, addr, resp_expected));
        if (fields == 3) begin
          u_axil.read_unanswered(AXIL_ADDR_W'(addr));
          check_held_response($sformatf("READ_UNANSWERED %03h", addr), "r", s_axil_rvalid,
                              s_axil_rresp, resp_expected);
        end
      end

      "IRQ": begin
        needed = 3;
        void'($sscanf(text, "%s %d %d", command, first, second));
        if (fields == 3) begin
          wait_irq($sformatf("IRQ %0d", first), first, second);
        end
      end

      "RESET_RESPONSES": begin
        check(reset_cycles != 0 && reset_response_errors == 0, $sformatf(
              "RESET_RESPONSES: %0d reset cycles since the start, %0d with bresp or rresp not OKAY",
              reset_cycles,
              reset_response_errors
              ));
      end

      "BURSTS": begin
        needed = 3;
        void'($sscanf(text, "%s %d %d", command, first, second));
        if (fields == 3) begin
          check(64'(u_mem.read_bursts) == first && 64'(u_mem.write_bursts) == second, $sformatf(
                "BURSTS: %0d read and %0d write bursts so far, expected %0d and %0d",
                u_mem.read_bursts,
                u_mem.write_bursts,
                first,
                second
                ));
        end
      end

      "WAIT_IRQ": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        wait_irq($sformatf("WAIT_IRQ %0d", first), 1, first);
      end

      "WAIT_IDLE": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        wait_idle(first);
      end

      "WAIT": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        repeat (32'(first)) @(negedge clk);
      end

      "WAIT_RD_OUT", "WAIT_WR_OUT": begin
        needed = 3;
        void'($sscanf(text, "%s %d %d", command, first, second));
        start = cycle;
        while (64'(command == "WAIT_RD_OUT" ? u_mem.read_outstanding : u_mem.write_outstanding) < first
               && cycle - start < second) begin
          @(negedge clk);
        end
        count = command == "WAIT_RD_OUT" ? u_mem.read_outstanding : u_mem.write_outstanding;
        check(
            count >= int'(first), $sformatf(
            "%s %0d: %0d bursts outstanding after %0d cycles", command, first, count, cycle - start
            ));
      end

      "RESET": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        rst_n = 1'b0;
        repeat (32'(first)) @(negedge clk);
        rst_n = 1'b1;
        reset_release = cycle;
        first_access_seen = 1'b0;
        u_axil.immediate = 1'b1;
      end

      "FIRST_ACCESS": begin
        check(first_access_seen && first_access == reset_release, $sformatf(
              "FIRST_ACCESS: rst_n rose before cycle %0d, first register address accepted %0s",
              reset_release,
              first_access_seen ? $sformatf(
                  "in cycle %0d", first_access
              ) : "never"
              ));
      end

      "CHECK": begin
        needed = 2;
        void'($sscanf(text, "%s %s", command, name));
        if (fields == 2) begin
          count = u_mem.check_image(resolve(name), records);
          if (count < 0) begin
            check(1'b0, {"CHECK cannot open ", resolve(name)});
          end else begin
            check(count == 0 && records != 0, $sformatf(
                  "CHECK %s: %0d of %0d records mismatch", name, count, records));
          end
        end
      end

      "NOWRITE": begin
        needed = 3;
        void'($sscanf(text, "%s %h %h", command, addr, addr_high));
        if (fields == 3) begin
          nowrite_low.push_back(addr);
          nowrite_high.push_back(addr_high);
        end
      end

      "CYCLES_BEGIN": begin
        needed = 2;
        void'($sscanf(text, "%s %s", command, name));
        span_begin[name] = cycle;
      end

      "CYCLES_END": begin
        needed = 3;
        void'($sscanf(text, "%s %s %d", command, name, first));
        if (fields == 3) begin
          if (!span_begin.exists(name)) begin
            check(1'b0, {"CYCLES_END without CYCLES_BEGIN for ", name});
          end else begin
            $display("MEASURE %s %0d", name, cycle - span_begin[name]);
            check(cycle - span_begin[name] <= first, $sformatf(
                  "CYCLES %s: %0d cycles, limit %0d", name, cycle - span_begin[name], first));
          end
        end
      end

      "READ_SPAN": begin
        needed = 4;
        void'($sscanf(text, "%s %s %h %d", command, name, addr, first));
        if (fields == 4) begin
          if (!span_begin.exists(name)) begin
            check(1'b0, {"READ_SPAN without CYCLES_BEGIN for ", name});
          end else begin
            u_axil.read(AXIL_ADDR_W'(addr), data, resp);
            start = cycle - span_begin[name];
            $display("MEASURE %s %0d", name, data);
            check(resp == AXI_RESP_OKAY && 64'(data) < start && 64'(data) + first >= start,
                  $sformatf(
                  "READ_SPAN %s: register %03h reads %0d, span %0d cycles, slack %0d",
                  name,
                  addr,
                  data,
                  start,
                  first
                  ));
          end
        end
      end

      "TRAFFIC_BEGIN": begin
        needed = 2;
        void'($sscanf(text, "%s %s", command, name));
        if (fields == 2) begin
          if (traffic_name != "") begin
            check(1'b0, {"TRAFFIC_BEGIN ", name, " while ", traffic_name, " is open"});
          end
          traffic_name = name;
          u_mem.traffic_begin();
        end
      end

      // Print the span's bytes and cycles and keep them in traffic.txt for the measurement script
      "TRAFFIC_END": begin
        needed = 2;
        void'($sscanf(text, "%s %s", command, name));
        if (fields == 2) begin
          traffic_ok = u_mem.traffic_end(traffic[0], traffic[1], traffic[2], bursts[0], bursts[1],
                                         traffic[3], traffic[4]);
          if (traffic_name != name) begin
            traffic_ok   = 1'b0;
            traffic_text = "no span of that name is open";
          end else if (!traffic_ok) begin
            traffic_text = "no command was accepted and answered in the span";
          end else begin
            traffic_text = "span closed";
          end
          check(traffic_ok && u_mem.read_outstanding == 0 && u_mem.write_outstanding == 0,
                $sformatf(
                "TRAFFIC_END %s: %s, %0d read and %0d write bursts outstanding",
                name,
                traffic_text,
                u_mem.read_outstanding,
                u_mem.write_outstanding
                ));
          traffic_text = $sformatf(
              "span %s read_bytes %0d write_bytes %0d strobe_bytes %0d read_bursts %0d",
              name,
              traffic[0],
              traffic[1],
              traffic[2],
              bursts[0]
          );
          traffic_text = {
            traffic_text,
            $sformatf(
                " write_bursts %0d first %0d last %0d cycles %0d",
                bursts[1],
                traffic[3],
                traffic[4],
                traffic[4] - traffic[3]
            )
          };
          $display("MEASURE traffic %s", traffic_text);
          if (traffic_ok && traffic_file != 0) begin
            $fdisplay(traffic_file, "%s", traffic_text);
            $fflush(traffic_file);
          end
          traffic_name = "";
        end
      end

      "PASS_CYCLES": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        pass_limit = first;
        pass_watch = 1'b1;
      end

      "READ_MEASURE": begin
        needed = 4;
        void'($sscanf(text, "%s %s %h %d", command, name, addr, first));
        if (fields == 4) begin
          u_axil.read(AXIL_ADDR_W'(addr), data, resp);
          $display("MEASURE %s %0d", name, data);
          check(resp == AXI_RESP_OKAY && 64'(data) <= first, $sformatf(
                "READ_MEASURE %s: register %03h reads %0d, limit %0d", name, addr, data, first));
        end
      end

      "PASSES": begin
        needed = 2;
        void'($sscanf(text, "%s %s", command, name));
        if (fields == 2) begin
          pass_expect_file = name;
          pass_expect_on   = 1'b1;
          if (!load_passes(resolve(name))) begin
            check(1'b0, {"PASSES cannot open ", resolve(name)});
          end
        end
      end

      "DUMP": begin
        needed = 6;
        void'($sscanf(text, "%s %s %h %d %d %h", command, name, addr, first, second, addr_high));
        if (fields == 6) begin
          check(dump_region(resolve(name), addr, 32'(first), 32'(second), addr_high), $sformatf(
                "DUMP %s: %0d rows of %0d bytes from %010h", name, first, second, addr));
        end
      end

      "WAIT_PASS": begin
        needed = 4;
        void'($sscanf(text, "%s %d %d %d", command, values[0], values[1], second));
        if (fields == 4) begin
          start = cycle;
          count = 0;
          while (cycle - start < second) begin
            @(negedge clk);
            if (pass_start && 64'(pass_info.level) == values[0]) begin
              count++;
              if (count >= int'(values[1])) begin
                break;
              end
            end
          end
          check(count >= int'(values[1]), $sformatf(
                "WAIT_PASS level %0d: %0d of %0d pass starts after %0d cycles",
                values[0],
                count,
                values[1],
                cycle - start
                ));
        end
      end

      "WAIT_TILE_READ": begin
        needed = 4;
        void'($sscanf(text, "%s %d %d %d", command, values[0], values[1], second));
        if (fields == 4) begin
          start = cycle;
          count = 0;
          while (count == 0 && cycle - start < second) begin
            @(negedge clk);
            if (read_command && 64'(read_command_data.tx) == values[0] &&
                64'(read_command_data.ty) == values[1]) begin
              count = 1;
            end
          end
          check(count != 0, $sformatf(
                "WAIT_TILE_READ %0d %0d: read command %0s after %0d cycles",
                values[0],
                values[1],
                count != 0 ? "seen" : "not seen",
                cycle - start
                ));
        end
      end

      "PUSH_ABORT": begin
        needed = 3;
        void'($sscanf(text, "%s %d %h", command, first, data));
        if (fields == 3) begin
          push_abort(first, data, pair_resp, taken_four);
          check(pair_resp[0] == AXI_RESP_OKAY && pair_resp[1] == AXI_RESP_OKAY, $sformatf(
                "PUSH_ABORT %0d %08h: push resp %0d, abort resp %0d",
                first,
                data,
                pair_resp[0],
                pair_resp[1]
                ));
          check(
              taken_four[1] == taken_four[0] && taken_four[2] == taken_four[0] + first &&
                taken_four[3] == taken_four[2],
              $sformatf(
              "PUSH_ABORT %0d: push accepted in cycles %0d and %0d, abort in %0d and %0d",
              first,
              taken_four[0],
              taken_four[1],
              taken_four[2],
              taken_four[3]
              ));
          $display("[%0d] PUSH_ABORT %0d: first read address %0s", cycle, first,
                   first_read_seen && first_read_cycle <= taken_four[2] ? $sformatf
                   ("%0d cycles after the push", first_read_cycle - push_cycle)
                   : "not presented by the abort");
        end
      end

      "ABORT_AT_PASS_START": begin
        needed = 5;
        void'($sscanf(text, "%s %d %d %h %d", command, values[0], values[1], data, first));
        if (fields == 5) begin
          abort_at_pass_start(32'(values[0]), 32'(values[1]), data, first, pass_abort);
          write_cycle = pass_abort.taken[0] > pass_abort.taken[1] ? pass_abort.taken[0] :
              pass_abort.taken[1];
          if (pass_abort.ok) begin
            $display(
                "[%0d] ABORT_AT_PASS_START %0d %0d: pass %0d reported in cycle %0d, pass %0d due and the abort planned to act in cycle %0d, abort applied in cycle %0d and acting in cycle %0d",
                cycle, values[0], values[1], values[1] - 1, pass_abort.report, values[1],
                pass_abort.acting, write_cycle + 1, write_cycle + 2);
          end
          check(
              pass_abort.ok && pass_abort.resp == AXI_RESP_OKAY &&
                    pass_abort.taken[0] == pass_abort.acting - 2 &&
                    pass_abort.taken[1] == pass_abort.acting - 2,
              $sformatf(
              "ABORT_AT_PASS_START %0d %0d: %0s",
              values[0],
              values[1],
              pass_abort.ok ? $sformatf(
                  "gap %0d cycles from the report in cycle %0d to the start in cycle %0d, write resp %0d accepted in cycles %0d and %0d, planned %0d",
                  pass_abort.gap,
                  pass_abort.gap_report,
                  pass_abort.gap_start,
                  pass_abort.resp,
                  pass_abort.taken[0],
                  pass_abort.taken[1],
                  pass_abort.acting - 2
              ) : {"no plan, ", pass_abort.problem}
              ));
          check(pass_abort.ok && pass_abort.late_starts == 0 && pass_abort.irq_low && irq_risen,
                $sformatf(
                "ABORT_AT_PASS_START %0d %0d: irq low before %0d, %0d pass starts after the report%0s, irq %0s",
                values[0],
                values[1],
                pass_abort.irq_low,
                pass_abort.late_starts,
                pass_abort.late_starts != 0 ? $sformatf(
                    ", the first in cycle %0d", pass_abort.first_late
                ) : "",
                irq_risen ? $sformatf(
                    "in cycle %0d", irq_rise
                ) : "never rose"
                ));
        end
      end

      "IRQ_AFTER_PUSH": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        if (fields == 2) begin
          irq_low = arm_irq();
          write_in_cycle(REG_JOB_PUSH, 32'h1, cycle, resp, taken_two);
          wait_irq_rise(first);
          push_timed = irq_risen && irq_low && resp == AXI_RESP_OKAY && taken_two[0] == taken_two[1];
          push_to_irq = irq_rise - taken_two[0];
          if (irq_risen) begin
            $display("MEASURE push_to_irq %0d", push_to_irq);
          end
          check(push_timed, $sformatf(
                "IRQ_AFTER_PUSH: irq low before %0d, push resp %0d accepted in cycles %0d and %0d, irq %0s",
                irq_low,
                resp,
                taken_two[0],
                taken_two[1],
                irq_risen ? $sformatf(
                    "%0d cycles later", push_to_irq
                ) : "never rose"
                ));
        end
      end

      "IRQ_AFTER_RELEASE": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        if (fields == 2) begin
          wait_held(first, held);
          irq_low = arm_irq();
          start   = cycle;
          u_mem.release_write_response();
          wait_irq_rise(first);
          release_timed  = held && irq_low && irq_risen;
          release_to_irq = irq_rise - start;
          if (irq_risen) begin
            $display("MEASURE release_to_irq %0d", release_to_irq);
          end
          check(release_timed, $sformatf(
                "IRQ_AFTER_RELEASE: response held alone %0d, irq low before %0d, irq %0s",
                held,
                irq_low,
                irq_risen ? $sformatf(
                    "%0d cycles after the release", release_to_irq
                ) : "never rose"
                ));
        end
      end

      "WAIT_HELD": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        if (fields == 2) begin
          wait_held(first, held);
          check(held, $sformatf(
                "WAIT_HELD %0d: held write response %0s",
                first,
                held ? "alone outstanding" : "not seen"
                ));
        end
      end

      // Release the held response in cycle R and have the write accepted in cycle A, so that it
      // takes effect offset cycles after the completion that the release brings
      "RELEASE_INVALIDATE": begin
        needed = 4;
        void'($sscanf(text, "%s %h %d %d", command, data, offset, first));
        if (fields == 4 && !(push_timed && release_timed)) begin
          check(1'b0,
                "RELEASE_INVALIDATE: needs IRQ_AFTER_PUSH and IRQ_AFTER_RELEASE to pass first");
        end else if (fields == 4) begin
          wait_held(first, held);
          irq_low = arm_irq();
          lead = longint'(release_to_irq) - longint'(push_to_irq) + longint'(ILLEGAL_CYCLES + 1) +
              longint'(offset);
          release_cycle = cycle + 1 + (lead < 0 ? longint'(-lead) : 0);
          write_cycle = longint'(release_cycle) + lead;
          fork
            begin
              while (cycle < release_cycle) @(negedge clk);
              u_mem.release_write_response();
            end
            write_in_cycle(CONTEXT_INVALIDATE, data, write_cycle, resp, taken_two);
          join
          wait_irq_rise(first);
          check(resp == AXI_RESP_OKAY && taken_two[0] == write_cycle && taken_two[1] == write_cycle,
                $sformatf(
                "RELEASE_INVALIDATE %0h %0d: write resp %0d, accepted in cycles %0d and %0d, planned %0d",
                data,
                offset,
                resp,
                taken_two[0],
                taken_two[1],
                write_cycle
                ));
          check(held && irq_low && irq_risen && irq_rise == release_cycle + release_to_irq,
                $sformatf(
                "RELEASE_INVALIDATE %0h %0d: response held alone %0d, released in cycle %0d, irq in %0d, expected %0d",
                data,
                offset,
                held,
                release_cycle,
                irq_risen ? irq_rise : 0,
                release_cycle + release_to_irq
                ));
        end
      end

      "READ_LEAD": begin
        needed = 2;
        void'($sscanf(text, "%s %d", command, first));
        if (fields == 2) begin
          if (first_read_seen) begin
            $display("MEASURE read_lead %0d", first_read_cycle - push_cycle);
          end
          check(first_read_seen && first_read_cycle - push_cycle <= first, $sformatf(
                "READ_LEAD %0d: first read address %0s",
                first,
                first_read_seen ? $sformatf(
                    "%0d cycles after the push", first_read_cycle - push_cycle
                ) : "not presented"
                ));
        end
      end

      "PROGRESS_WATCH": begin
        needed = 4;
        void'($sscanf(text, "%s %d %d %d", command, values[0], values[1], first));
        if (fields == 4) begin
          progress_watch(32'(values[0]), 32'(values[1]), first);
        end
      end

      "END": begin
        at_end = 1'b1;
      end

      default: begin
        fields = 0;
      end
    endcase

    // Fail a line with too few or too many fields
    if (most < needed) begin
      most = needed;
    end
    if (fields < needed || fields > most) begin
      check(1'b0, $sformatf("line %0d not understood: %s", line_number, text));
    end
  endtask

  // Scenario player, which acts on the falling edge like the register driver
  initial begin
    int fd;
    string text;
    bit at_end;
    longint unsigned limit;

    at_end = 1'b0;
    dof_tb_set_error_limit(ERROR_LIMIT);
    if ($value$plusargs("watchdog=%d", limit)) begin
      watchdog = limit;
    end
    if (!$value$plusargs("case=%s", folder)) begin
      check(1'b0, "no +case=<folder> given");
      finish_run();
    end
    fd = $fopen({folder, "/scenario.txt"}, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", folder, "/scenario.txt"});
      finish_run();
    end
    $display("case %s, watchdog %0d cycles", folder, watchdog);

    // Start a fresh pass log, so no earlier run's passes are measured
    pass_file = $fopen({folder, "/pass_times.txt"}, "w");
    if (pass_file == 0) begin
      check(1'b0, {"cannot write ", folder, "/pass_times.txt"});
    end
    traffic_file = $fopen({folder, "/traffic.txt"}, "w");
    if (traffic_file == 0) begin
      check(1'b0, {"cannot write ", folder, "/traffic.txt"});
    end

    // Apply the initial reset
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    while (!at_end && $fgets(
        text, fd
    ) != 0) begin
      line_number++;
      current_text = strip(text);
      execute(current_text, at_end);
    end
    $fclose(fd);
    if (!at_end) begin
      check(1'b0, "scenario ended without END");
    end
    finish_run();
  end

endmodule
