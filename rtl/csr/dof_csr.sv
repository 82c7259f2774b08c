// Registers, job queue and interrupt

module dof_csr
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    dof_job_if.csr    job,
    dof_stream_if.dst tile_event,
    dof_stream_if.dst wdma_event,
    dof_stream_if.dst check_event,

    output logic irq
);

  localparam int unsigned PAR_REGS = int'(PAR_FB_CONF_CAP[6:2]) + 1;
  localparam int unsigned JOB_REGS = 15;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int unsigned LOG_ENTRY_W = TAG_W + TILE_Y_W + TILE_X_W + 4;

  // An illegal job completes this many cycles after its start cycle
  localparam logic [31:0] DECISION_CYCLES = 32'd10;

  // Implemented bits of the staging registers
  localparam logic [JOB_REGS-1:0][31:0] JOB_MASK = {
    32'h03FF_FFFF, {7{32'h0000_00FF, 32'hFFFF_FFFF}}
  };

  // Register indices
  localparam int unsigned G_ID = int'(REG_ID[5:2]);
  localparam int unsigned G_STATUS = int'(REG_STATUS[5:2]);
  localparam int unsigned G_PROGRESS = int'(REG_PROGRESS[5:2]);
  localparam int unsigned G_DONE_COUNT = int'(REG_DONE_COUNT[5:2]);
  localparam int unsigned G_LAST_STATUS = int'(REG_LAST_STATUS[5:2]);
  localparam int unsigned G_LAST_CYCLES = int'(REG_LAST_CYCLES[5:2]);
  localparam int unsigned G_IRQ_STATUS = int'(REG_IRQ_STATUS[5:2]);
  localparam int unsigned G_IRQ_ENABLE = int'(REG_IRQ_ENABLE[5:2]);
  localparam int unsigned G_ERRLOG_COUNT = int'(REG_ERRLOG_COUNT[5:2]);
  localparam int unsigned G_ERRLOG_HEAD = int'(REG_ERRLOG_HEAD[5:2]);
  localparam int unsigned G_ERRLOG_POP = int'(REG_ERRLOG_POP[5:2]);
  localparam int unsigned G_ABORT = int'(REG_ABORT[5:2]);
  localparam int unsigned G_QUEUE_FLUSH = int'(REG_QUEUE_FLUSH[5:2]);
  localparam int unsigned G_CTX_INVALIDATE = int'(REG_CTX_INVALIDATE[5:2]);
  localparam int unsigned G_LAST = G_CTX_INVALIDATE;
  localparam int unsigned J_CTRL = int'(REG_JOB_CTRL[5:2]);
  localparam int unsigned J_PUSH = int'(REG_JOB_PUSH[5:2]);

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_RESOLVE,
    RUN_CHECK,
    RUN_ACTIVE
  } run_state_e;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_JOB,
    AREA_CTX,
    AREA_PSET
  } area_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [TILE_Y_W-1:0] ty;
    logic [TILE_X_W-1:0] tx;
    err_code_e code;
  } log_entry_t;

  // AXI4-Lite front
  logic                   write_valid;
  logic [AXIL_ADDR_W-1:2] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [            3:0] write_strb;
  logic                   write_error;
  logic [AXIL_ADDR_W-1:2] read_addr;
  logic [AXIL_DATA_W-1:0] read_data;
  logic                   read_error;

  dof_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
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
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .write_valid   (write_valid),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .write_strb    (write_strb),
      .write_error   (write_error),
      .read_addr     (read_addr),
      .read_data     (read_data),
      .read_error    (read_error)
  );

  // Register state
  logic        [   JOB_REGS-1:0][31:0] job_reg;
  logic        [   IRQ_BITS-1:0]       irq_status;
  logic        [   IRQ_BITS-1:0]       irq_enable;
  logic        [           31:0]       done_count;
  logic        [           31:0]       last_status;
  logic        [           31:0]       last_cycles;
  logic        [           31:0]       progress;

  // Job control state
  run_state_e                          run_state;
  logic                                running;
  logic        [      TAG_W-1:0]       run_tag;
  logic        [     PSET_W-1:0]       run_pset;
  logic        [   CAMERA_W-1:0]       run_camera;
  logic                                run_ctx_update;
  logic                                run_no_prior;
  logic                                aborting;
  logic        [            1:0]       settle;
  logic                                writes_seen;
  logic                                writes_finished;
  logic        [           31:0]       run_cycles;
  logic                                run_read_err;
  logic                                run_write_err;
  logic                                run_wtimeout;
  logic                                start_pulse;
  job_t                                job_shadow;
  params_t                             par_shadow;
  logic                                illegal_pending;
  logic        [      TAG_W-1:0]       illegal_tag;
  logic                                decision;

  // Prior resolution and contexts
  job_t                                resolved_job;
  logic                                context_miss;
  logic                                miss_pending;
  logic                                take_miss;
  logic                                miss_entry;
  logic        [    CAMERAS-1:0]       ctx_invalidate;
  logic                                ctx_update;
  logic                                ctx_update_valid;
  logic        [           31:0]       ctx_read_data;
  context_t    [    CAMERAS-1:0]       contexts;

  // Parameter sets
  logic        [           31:0]       pset_read_data;
  params_t                             selected_par;

  // Event holding registers
  logic                                tile_held;
  logic                                wdma_held;
  logic                                check_held;
  log_entry_t                          tile_entry;
  log_entry_t                          wdma_entry;
  log_entry_t                          check_entry;

  // Write decode
  area_e                               write_area;
  logic        [            4:0]       write_index;
  logic        [           31:0]       byte_mask;
  logic        [     PSET_W-1:0]       write_set;
  logic                                write_mapped;
  logic                                write_to_pset;
  logic                                write_pset_busy;
  logic                                push_request;
  logic                                push_refused;
  logic                                abort_request;
  logic                                abort_accept;
  logic                                abort_ignored;
  logic                                flush_request;
  logic                                log_pop_request;
  logic                                irq_clear_request;

  // Queue
  queued_job_t                         staged_job;
  logic                                push_full;
  logic                                push_duplicate;
  logic                                queue_pop;
  logic        [      TAG_W-1:0]       head_tag;
  logic        [     PSET_W-1:0]       head_pset;
  queued_job_t                         head_job;
  logic        [    LEVEL_W-1:0]       queue_level;
  logic        [      PSETS-1:0]       set_in_use;

  // Error log
  logic                                log_append;
  log_entry_t                          log_entry;
  logic                                log_stored;
  logic                                log_dropped;
  logic        [LOG_ENTRY_W-1:0]       log_head;
  logic        [LOG_COUNT_W-1:0]       log_count;
  logic        [           15:0]       log_lost;
  logic                                write_log;
  log_entry_t                          write_entry;
  logic                                illegal_entry;
  logic                                take_illegal;
  logic                                take_tile;
  logic                                take_wdma;
  logic                                take_check;

  // Completion
  logic                                all_idle;
  logic                                running_after;
  logic                                job_illegal;
  logic                                complete_now;
  logic                                complete_aborted;
  logic                                complete_illegal;
  logic        [            6:0]       complete_bits;
  logic                                tile_take;
  logic                                wdma_take;
  logic                                check_take;
  logic                                read_err_next;
  logic                                write_err_next;
  logic                                wtimeout_next;
  logic        [   IRQ_BITS-1:0]       irq_set;

  // Classify a word address
  function automatic area_e area_of(input logic [AXIL_ADDR_W-1:2] addr);
    if (addr[11:6] == REG_ID[11:6]) begin
      return (addr[5:2] <= 4'(G_LAST)) ? AREA_GLOBAL : AREA_NONE;
    end
    if (addr[11:6] == REG_JOB_PREV_LO[11:6]) begin
      return AREA_JOB;
    end
    if (addr[11:7] == REG_CTX0[11:7]) begin
      return (addr[4:2] <= CTX_FLOW_STRIDE[4:2]) ? AREA_CTX : AREA_NONE;
    end
    if (addr[11:7] >= REG_PSET0[11:7] && addr[11:7] <= REG_PSET3[11:7] &&
        addr[6:2] < 5'(PAR_REGS)) begin
      return AREA_PSET;
    end
    return AREA_NONE;
  endfunction

  // Number the parameter set of an address
  function automatic logic [PSET_W-1:0] set_of(input logic [AXIL_ADDR_W-1:7] block);
    return PSET_W'(block - REG_PSET0[11:7]);
  endfunction

  // Ignore protection attributes
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // Decode the applied write
  assign write_area = area_of(write_addr);
  assign write_index = write_addr[6:2];
  assign write_set = set_of(write_addr[11:7]);
  assign write_mapped = write_area != AREA_NONE;
  assign write_to_pset = write_area == AREA_PSET;
  assign write_pset_busy = write_to_pset && set_in_use[write_set];
  assign byte_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };

  assign push_request = write_valid && write_area == AREA_JOB && write_index[3:0] == 4'(J_PUSH);
  assign push_refused = push_full || push_duplicate;
  assign flush_request = write_valid && write_area == AREA_GLOBAL &&
      write_index[3:0] == 4'(G_QUEUE_FLUSH) && write_data[0];
  assign log_pop_request = write_valid && write_area == AREA_GLOBAL &&
      write_index[3:0] == 4'(G_ERRLOG_POP);
  assign irq_clear_request = write_valid && write_area == AREA_GLOBAL &&
      write_index[3:0] == 4'(G_IRQ_STATUS);
  assign abort_request = write_valid && write_area == AREA_GLOBAL &&
      write_index[3:0] == 4'(G_ABORT);
  assign ctx_invalidate = (write_valid && write_area == AREA_GLOBAL &&
      write_index[3:0] == 4'(G_CTX_INVALIDATE)) ? write_data[CAMERAS-1:0] : '0;

  // Apply an abort only to the running job that is not completing
  assign abort_accept = abort_request && running_after && write_data[TAG_W-1:0] == run_tag;
  assign abort_ignored = abort_request && !abort_accept;

  assign write_error = !write_mapped || write_pset_busy || (push_request && push_refused);

  // Stage a job from the descriptor registers
  always_comb begin
    staged_job.prev_base = {job_reg[1][7:0], job_reg[0]};
    staged_job.cur_base = {job_reg[3][7:0], job_reg[2]};
    staged_job.next_base = {job_reg[5][7:0], job_reg[4]};
    staged_job.prior_base = {job_reg[7][7:0], job_reg[6]};
    staged_job.mask_base = {job_reg[9][7:0], job_reg[8]};
    staged_job.out_base = {job_reg[11][7:0], job_reg[10]};
    staged_job.stats_base = {job_reg[13][7:0], job_reg[12]};
    staged_job.tag = job_reg[J_CTRL][15:0];
    staged_job.pset = {job_reg[J_CTRL][21], job_reg[J_CTRL][16]};
    staged_job.prior_src  = job_reg[J_CTRL][22] ? PRIOR_CONTEXT :
        job_reg[J_CTRL][17] ? PRIOR_ADDRESS : PRIOR_NONE;
    staged_job.mask_en = job_reg[J_CTRL][18];
    staged_job.stats_en = job_reg[J_CTRL][19];
    staged_job.fb_en = job_reg[J_CTRL][20];
    staged_job.ctx_update = job_reg[J_CTRL][23];
    staged_job.camera = job_reg[J_CTRL][25:24];
  end

  // Queue jobs
  dof_csr_queue u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (push_request),
      .push_job      (staged_job),
      .push_full     (push_full),
      .push_duplicate(push_duplicate),
      .flush         (flush_request),
      .pop           (queue_pop),
      .head_tag      (head_tag),
      .head_pset     (head_pset),
      .head_job      (head_job),
      .run_valid     (running_after),
      .run_tag       (run_tag),
      .run_pset      (run_pset),
      .level         (queue_level),
      .set_in_use    (set_in_use)
  );

  // Hold the parameter sets
  dof_csr_pset u_pset (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (write_valid && write_to_pset && !write_pset_busy),
      .write_set  (write_set),
      .write_index(write_index),
      .write_data (write_data),
      .write_mask (byte_mask),
      .read_set   (set_of(read_addr[11:7])),
      .read_index (read_addr[6:2]),
      .read_data  (pset_read_data),
      .select_set (run_pset),
      .selected   (selected_par)
  );

  // Write the staging registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= '0;
    end else if (write_valid && write_area == AREA_JOB && write_index[3:0] != 4'(J_PUSH)) begin
      job_reg[write_index[3:0]] <= (job_reg[write_index[3:0]] &
          ~(byte_mask & JOB_MASK[write_index[3:0]])) |
          (write_data & byte_mask & JOB_MASK[write_index[3:0]]);
    end
  end

  // Write the interrupt enables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (write_valid && write_area == AREA_GLOBAL &&
                 write_index[3:0] == 4'(G_IRQ_ENABLE)) begin
      irq_enable <= (irq_enable & ~byte_mask[IRQ_BITS-1:0]) |
          (write_data[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]);
    end
  end

  // Keep the camera contexts
  dof_csr_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .queued             (head_job),
      .resolve_width      (selected_par.width),
      .resolve_height     (selected_par.height),
      .resolve_flow_stride(selected_par.flow_stride),
      .resolved           (resolved_job),
      .miss               (context_miss),
      .update             (ctx_update),
      .update_camera      (run_camera),
      .update_valid       (ctx_update_valid),
      .update_tag         (run_tag),
      .update_base        (job_shadow.out_base),
      .update_width       (par_shadow.width),
      .update_height      (par_shadow.height),
      .update_flow_stride (par_shadow.flow_stride),
      .invalidate         (ctx_invalidate),
      .read_camera        (read_addr[6:5]),
      .read_index         (read_addr[4:2]),
      .read_data          (ctx_read_data),
      .contexts           (contexts)
  );

  // Update the context of a completing job with the update bit
  assign ctx_update = complete_now && run_ctx_update;
  assign ctx_update_valid = !(complete_bits[LAST_WRITE_ERR] || complete_bits[LAST_WTIMEOUT] ||
      complete_bits[LAST_ABORTED] || complete_bits[LAST_ILLEGAL]);

  // Check legality of the shadowed job
  dof_csr_legal u_legal (
      .clk    (clk),
      .job    (job_shadow),
      .par    (par_shadow),
      .illegal(job_illegal)
  );

  // Decide completion
  assign all_idle = job.rdma_idle && job.tile_idle && job.tmem_idle && job.pyr_idle &&
      job.warp_idle && job.grad_idle && job.lvl_idle &&
      job.sor_idle && job.out_idle && job.wdma_idle;
  assign decision = run_state == RUN_CHECK && run_cycles == DECISION_CYCLES;
  assign complete_aborted = aborting && ((run_state == RUN_CHECK) ||
      (run_state == RUN_ACTIVE && settle == 2'd2 && all_idle));
  assign complete_illegal = decision && !aborting && job_illegal;
  // A normal job completes once its writes are done and every unit has finished with it, so the
  // next job never starts while a unit still returns rows or buffers of this one.
  assign writes_finished = writes_seen || job.writes_done;
  assign complete_now = complete_aborted || complete_illegal ||
      (run_state == RUN_ACTIVE && !aborting && writes_finished && settle == 2'd2 && all_idle);

  // Treat a job completing in this cycle as gone for writes applied in it
  assign running_after = running && !complete_now;

  // Fold events accepted this cycle into the outcome
  assign tile_take = tile_event.valid && tile_event.ready;
  assign wdma_take = wdma_event.valid && wdma_event.ready;
  assign check_take = check_event.valid && check_event.ready;
  always_comb begin
    read_err_next  = run_read_err;
    write_err_next = run_write_err;
    wtimeout_next  = run_wtimeout;
    if (tile_take && tile_event.data.code == ERR_READ) begin
      read_err_next = 1'b1;
    end
    if (check_take && check_event.data.code == ERR_CHECK_READ) begin
      read_err_next = 1'b1;
    end
    if (wdma_take && wdma_event.data.code == ERR_WRITE) begin
      write_err_next = 1'b1;
    end
    if (wdma_take && wdma_event.data.code == ERR_WTIMEOUT) begin
      wtimeout_next = 1'b1;
    end
  end

  always_comb begin
    complete_bits = '0;
    complete_bits[LAST_DONE] = 1'b1;
    complete_bits[LAST_READ_ERR] = read_err_next;
    complete_bits[LAST_WRITE_ERR] = write_err_next;
    complete_bits[LAST_WTIMEOUT] = wtimeout_next;
    complete_bits[LAST_ABORTED] = complete_aborted;
    complete_bits[LAST_ILLEGAL] = complete_illegal;
    complete_bits[LAST_NO_PRIOR] = run_no_prior;
  end

  assign queue_pop = run_state == RUN_IDLE && queue_level != '0;

  // Run jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_state <= RUN_IDLE;
      running <= 1'b0;
      run_tag <= '0;
      run_pset <= '0;
      run_camera <= '0;
      run_ctx_update <= 1'b0;
      run_no_prior <= 1'b0;
      aborting <= 1'b0;
      settle <= '0;
      writes_seen <= 1'b0;
      run_cycles <= '0;
      run_read_err <= 1'b0;
      run_write_err <= 1'b0;
      run_wtimeout <= 1'b0;
      start_pulse <= 1'b0;
      job_shadow <= '0;
      par_shadow <= '0;
      done_count <= '0;
      last_status <= '0;
      last_cycles <= '0;
    end else begin
      start_pulse   <= 1'b0;
      run_read_err  <= read_err_next && running;
      run_write_err <= write_err_next && running;
      run_wtimeout  <= wtimeout_next && running;
      if (running && run_cycles != '1) begin
        run_cycles <= run_cycles + 32'd1;
      end
      if (abort_accept) begin
        aborting <= 1'b1;
      end
      case (run_state)
        RUN_IDLE: begin
          if (queue_pop) begin
            run_state <= RUN_RESOLVE;
            running <= 1'b1;
            run_tag <= head_tag;
            run_pset <= head_pset;
            run_cycles <= 32'd1;
            run_read_err <= 1'b0;
            run_write_err <= 1'b0;
            run_wtimeout <= 1'b0;
          end
        end
        RUN_RESOLVE: begin
          run_state <= RUN_CHECK;
          run_camera <= head_job.camera;
          run_ctx_update <= head_job.ctx_update;
          run_no_prior <= context_miss;
        end
        RUN_CHECK: begin
          if (decision && !complete_now) begin
            run_state <= RUN_ACTIVE;
            start_pulse <= 1'b1;
            settle <= '0;
          end
        end
        RUN_ACTIVE: begin
          if (settle != 2'd2) begin
            settle <= settle + 2'd1;
          end
          if (job.writes_done) begin
            writes_seen <= 1'b1;
          end
        end
        default: begin
          run_state <= RUN_IDLE;
        end
      endcase
      if (complete_now) begin
        run_state <= RUN_IDLE;
        writes_seen <= 1'b0;
        running <= 1'b0;
        aborting <= 1'b0;
        done_count <= done_count + 32'd1;
        last_status <= {run_tag, 9'd0, complete_bits};
        last_cycles <= run_cycles;
      end
      if (run_state == RUN_RESOLVE) begin
        job_shadow <= resolved_job;
        par_shadow <= selected_par;
      end
    end
  end

  // Drive the job bus
  assign job.start = start_pulse;
  assign job.job = job_shadow;
  assign job.par = par_shadow;
  assign job.abort = aborting;

  // Hold incoming events until logged
  assign tile_event.ready = rst_n && !tile_held;
  assign wdma_event.ready = rst_n && !wdma_held;
  assign check_event.ready = rst_n && !check_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_held <= 1'b0;
      wdma_held <= 1'b0;
      check_held <= 1'b0;
      illegal_pending <= 1'b0;
      miss_pending <= 1'b0;
    end else begin
      if (tile_take) begin
        tile_held <= 1'b1;
      end else if (take_tile) begin
        tile_held <= 1'b0;
      end
      if (check_take) begin
        check_held <= 1'b1;
      end else if (take_check) begin
        check_held <= 1'b0;
      end
      if (wdma_take) begin
        wdma_held <= 1'b1;
      end else if (take_wdma) begin
        wdma_held <= 1'b0;
      end
      miss_pending <= miss_entry && !take_miss;
      if (complete_illegal && !take_illegal) begin
        illegal_pending <= 1'b1;
      end else if (take_illegal) begin
        illegal_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_take) begin
      tile_entry <= '{
          tag: run_tag,
          ty: tile_event.data.ty,
          tx: tile_event.data.tx,
          code: tile_event.data.code
      };
    end
    if (wdma_take) begin
      wdma_entry <= '{
          tag: run_tag,
          ty: wdma_event.data.ty,
          tx: wdma_event.data.tx,
          code: wdma_event.data.code
      };
    end
    if (check_take) begin
      check_entry <= '{
          tag: run_tag,
          ty: check_event.data.ty,
          tx: check_event.data.tx,
          code: check_event.data.code
      };
    end
    if (complete_illegal) begin
      illegal_tag <= run_tag;
    end
  end

  // Form the log entry of a register write
  always_comb begin
    write_log   = 1'b0;
    write_entry = '{tag: '0, ty: '0, tx: '0, code: ERR_NONE};
    if (write_valid && write_pset_busy) begin
      write_log   = 1'b1;
      write_entry = '{tag: '0, ty: '0, tx: TILE_X_W'(write_set), code: ERR_PARAM_BUSY};
    end else if (push_request && push_full) begin
      write_log   = 1'b1;
      write_entry = '{tag: staged_job.tag, ty: '0, tx: '0, code: ERR_QUEUE_FULL};
    end else if (push_request && push_duplicate) begin
      write_log   = 1'b1;
      write_entry = '{tag: staged_job.tag, ty: '0, tx: '0, code: ERR_DUP_TAG};
    end else if (abort_ignored) begin
      write_log   = 1'b1;
      write_entry = '{tag: write_data[TAG_W-1:0], ty: '0, tx: '0, code: ERR_ABORT_IGNORED};
    end
  end

  // Arbitrate log entries, one per cycle
  // A held event waits with its ready low, so none is lost. A context miss and an illegal job
  // are logged in their own cycle unless a register write takes it, so they stay ahead of a
  // later abort.
  assign miss_entry = miss_pending || (run_state == RUN_RESOLVE && context_miss);
  assign illegal_entry = illegal_pending || complete_illegal;
  assign take_miss = miss_entry && !write_log;
  assign take_illegal = illegal_entry && !write_log && !miss_entry;
  assign take_tile = tile_held && !write_log && !miss_entry && !illegal_entry;
  assign take_check = check_held && !write_log && !miss_entry && !illegal_entry && !tile_held;
  assign take_wdma = wdma_held && !write_log && !miss_entry && !illegal_entry && !tile_held &&
      !check_held;

  always_comb begin
    log_append = 1'b1;
    if (write_log) begin
      log_entry = write_entry;
    end else if (miss_pending) begin
      log_entry = '{tag: run_tag, ty: '0, tx: TILE_X_W'(run_camera), code: ERR_CONTEXT_MISS};
    end else if (miss_entry) begin
      log_entry = '{
          tag: run_tag,
          ty: '0,
          tx: TILE_X_W'(head_job.camera),
          code: ERR_CONTEXT_MISS
      };
    end else if (illegal_pending) begin
      log_entry = '{tag: illegal_tag, ty: '0, tx: '0, code: ERR_ILLEGAL};
    end else if (complete_illegal) begin
      log_entry = '{tag: run_tag, ty: '0, tx: '0, code: ERR_ILLEGAL};
    end else if (tile_held) begin
      log_entry = tile_entry;
    end else if (check_held) begin
      log_entry = check_entry;
    end else if (wdma_held) begin
      log_entry = wdma_entry;
    end else begin
      log_append = 1'b0;
      log_entry  = '{tag: '0, ty: '0, tx: '0, code: ERR_NONE};
    end
  end

  dof_csr_errlog u_errlog (
      .clk    (clk),
      .rst_n  (rst_n),
      .append (log_append),
      .entry  (log_entry),
      .pop    (log_pop_request),
      .head   (log_head),
      .count  (log_count),
      .lost   (log_lost),
      .stored (log_stored),
      .dropped(log_dropped)
  );

  // Collect interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = complete_now;
    irq_set[IRQ_ERROR] = complete_now && (complete_bits[LAST_READ_ERR] ||
        complete_bits[LAST_WRITE_ERR] || complete_bits[LAST_WTIMEOUT] ||
        complete_bits[LAST_ILLEGAL]);
    irq_set[IRQ_ABORTED] = complete_aborted;
    irq_set[IRQ_LOGGED] = log_stored;
    irq_set[IRQ_WTIMEOUT] = wdma_take && wdma_event.data.code == ERR_WTIMEOUT;
    irq_set[IRQ_ABORT_IGNORED] = abort_ignored;
    irq_set[IRQ_LOG_OVERFLOW] = log_dropped;
  end

  // Update interrupt status
  // A new event of a bit overrides a clear of that bit in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~(irq_clear_request ? write_data[IRQ_BITS-1:0] &
          byte_mask[IRQ_BITS-1:0] : '0)) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Sample progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      progress <= '0;
    end else begin
      progress <= {8'd0, job.prog_pass, 2'd0, job.prog_level, 3'd0, job.prog_ty, 3'd0, job.prog_tx};
    end
  end

  // Read registers
  always_comb begin
    area_e read_area;
    logic [3:0] read_index;
    read_area  = area_of(read_addr);
    read_index = read_addr[5:2];
    read_data  = '0;
    read_error = 1'b0;
    case (read_area)
      AREA_GLOBAL: begin
        case (read_index)
          4'(G_ID): read_data = ID_VALUE;
          4'(G_STATUS):
          read_data = {
            running ? run_tag : 16'd0, 7'd0, queue_level, 1'b0, log_count != '0, aborting, running
          };
          4'(G_PROGRESS): read_data = progress;
          4'(G_DONE_COUNT): read_data = done_count;
          4'(G_LAST_STATUS): read_data = last_status;
          4'(G_LAST_CYCLES): read_data = last_cycles;
          4'(G_IRQ_STATUS): read_data = 32'(irq_status);
          4'(G_IRQ_ENABLE): read_data = 32'(irq_enable);
          4'(G_ERRLOG_COUNT): read_data = {log_lost, 11'd0, log_count};
          4'(G_ERRLOG_HEAD): begin
            read_data = {log_head[LOG_ENTRY_W-1-:TAG_W], 2'd0, log_head[LOG_ENTRY_W-TAG_W-1:0]};
          end
          default: read_data = '0;
        endcase
      end
      AREA_JOB: begin
        read_data = (read_index == 4'(J_PUSH)) ? '0 : job_reg[read_index];
      end
      AREA_CTX: begin
        read_data = ctx_read_data;
      end
      AREA_PSET: begin
        read_data = pset_read_data;
      end
      default: begin
        read_error = 1'b1;
      end
    endcase
  end

`ifndef SYNTHESIS
  // Check local invariants
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !running)
  else $error("dof_csr: pop while a job runs");

  assert property (@(posedge clk) disable iff (!rst_n) complete_now |-> running)
  else $error("dof_csr: completion without a running job");

  assert property (@(posedge clk) disable iff (!rst_n) complete_illegal |-> !illegal_pending)
  else $error("dof_csr: illegal job entry not yet logged");
`endif

endmodule
