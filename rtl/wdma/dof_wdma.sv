// Result and statistics write DMA

module dof_wdma
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.wdma   job,
    dof_stream_if.dst cmd,
    dof_stream_if.dst beat,
    dof_stream_if.src wdma_event,

    // AXI4 manager, write
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp
);

  // Beat buffer holds one full burst plus the next, so W can stream back to back
  localparam int unsigned BUFFER_DEPTH = 2 * AXI_MAX_BEATS;
  localparam int unsigned BUFFER_INDEX_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned BUFFER_POINTER_W = BUFFER_INDEX_W + 1;
  localparam int unsigned BURST_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int unsigned BURST_INDEX_W = $clog2(BURST_DEPTH);
  localparam int unsigned BURST_POINTER_W = BURST_INDEX_W + 1;
  localparam int unsigned EVENT_DEPTH = 2 * AXI_MAX_OUTSTANDING;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned BEATS_W = 13;
  localparam int unsigned BURST_BEATS_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned PAGE_BEATS_W = 9;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - 4;
  localparam int unsigned PAGE_ADDR_W = AXI_ADDR_W - 12;
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned TIME_W = 32;

  // Outstanding-burst table entry
  typedef struct packed {
    logic [3:0]          last_beat;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    logic                job_last;
  } burst_t;

  // Buffered beat
  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } slot_t;

  // W stage entry
  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } w_entry_t;

  // Command splitting
  logic                              cmd_busy;
  logic                              cmd_ready;
  logic       [     LINE_ADDR_W-1:0] line_addr;
  logic       [         BEATS_W-1:0] remaining;
  logic       [        TILE_X_W-1:0] cmd_tx;
  logic       [        TILE_Y_W-1:0] cmd_ty;
  logic                              cmd_job_last;
  logic       [    PAGE_BEATS_W-1:0] page_beats;
  logic       [   BURST_BEATS_W-1:0] burst_beats;
  logic       [    PAGE_BEATS_W-1:0] line_low_next;
  logic                              burst_final;
  logic                              cmd_take;
  logic                              aw_load;

  // Beat buffer
  logic                              beat_ready;
  logic                              beat_take;
  logic                              beat_write;
  logic       [BUFFER_POINTER_W-1:0] write_pointer;
  logic       [BUFFER_POINTER_W-1:0] read_pointer;
  logic       [BUFFER_POINTER_W-1:0] claim_pointer;
  logic       [BUFFER_POINTER_W-1:0] occupancy;
  logic       [BUFFER_POINTER_W-1:0] occupancy_next;
  logic       [BUFFER_POINTER_W-1:0] unclaimed;
  slot_t                             read_slot;

  // Burst table
  burst_t                            burst_table       [BURST_DEPTH];
  logic       [          TIME_W-1:0] burst_time        [BURST_DEPTH];
  logic       [ BURST_POINTER_W-1:0] alloc_pointer;
  logic       [ BURST_POINTER_W-1:0] accept_pointer;
  logic       [ BURST_POINTER_W-1:0] fetch_pointer;
  logic       [ BURST_POINTER_W-1:0] wdone_pointer;
  logic       [ BURST_POINTER_W-1:0] scan_pointer;
  logic       [ BURST_POINTER_W-1:0] response_pointer;
  logic       [ BURST_POINTER_W-1:0] report_pointer;
  logic       [ BURST_POINTER_W-1:0] outstanding;
  logic       [ BURST_POINTER_W-1:0] table_used;
  logic       [ BURST_POINTER_W-1:0] unscanned;
  logic                              room_for_burst;

  // Address channel
  logic                              aw_valid;
  logic                              aw_accept;

  // Data channel
  logic                              fetch;
  logic                              fetch_last;
  logic       [                 3:0] fetch_beat;
  logic                              inflight;
  logic                              inflight_last;
  logic                              w_valid;
  w_entry_t                          w_out;
  w_entry_t                          w_incoming;
  w_entry_t                          stage_queue       [          2];
  logic       [                 1:0] stage_count;
  logic                              w_pop;
  logic                              out_load;
  logic                              w_last_accept;

  // Responses, timeout and events
  logic                              bready;
  logic                              b_take;
  logic       [     BURST_DEPTH-1:0] burst_failed;
  logic                              report_ready;
  logic                              report_failed;
  logic                              report_step;
  logic                              error_push;
  logic                              job_last_seen;
  logic                              writes_done_pulse;
  logic                              done_ready;
  logic       [          TIME_W-1:0] now;
  logic       [ BURST_POINTER_W-1:0] scan_next;
  logic                              scan_valid;
  logic                              following_valid;
  logic                              scan_step;
  logic       [          TIME_W-1:0] scan_elapsed;
  logic       [          TIME_W-1:0] following_elapsed;
  logic                              due_valid;
  logic       [          TIME_W-1:0] due_elapsed;
  logic                              timeout_due;
  logic                              scan_answered;
  logic                              timeout_fire;
  logic                              scan_advance;
  logic                              event_push;
  err_event_t                        event_data;
  logic                              event_room;
  logic                              event_in_ready;
  logic       [   EVENT_COUNT_W-1:0] event_count;
  logic                              idle;
  logic                              idle_reg;

  // Ignore response IDs
  logic                              unused_bid;
  assign unused_bid = ^{m_axi_bid, m_axi_bresp[0]};

  // Size the next burst
  // A burst is the shortest of 16 beats, the rest of the command and the rest of the 4 KB page.
  assign page_beats = PAGE_BEATS_W'(256) - PAGE_BEATS_W'(line_addr[7:0]);
  always_comb begin
    burst_beats = BURST_BEATS_W'(AXI_MAX_BEATS);
    if (remaining < BEATS_W'(burst_beats)) begin
      burst_beats = BURST_BEATS_W'(remaining);
    end
    if (page_beats < PAGE_BEATS_W'(burst_beats)) begin
      burst_beats = BURST_BEATS_W'(page_beats);
    end
  end
  assign burst_final = remaining == BEATS_W'(burst_beats);
  assign line_low_next = PAGE_BEATS_W'(line_addr[7:0]) + PAGE_BEATS_W'(burst_beats);

  // Issue a burst once its data is buffered
  assign outstanding = alloc_pointer - response_pointer;
  assign table_used = alloc_pointer - report_pointer;
  assign unclaimed = write_pointer - claim_pointer;
  assign room_for_burst = outstanding < BURST_POINTER_W'(AXI_MAX_OUTSTANDING) &&
      table_used < BURST_POINTER_W'(BURST_DEPTH) && event_room;
  assign aw_accept = aw_valid && m_axi_awready;
  assign aw_load = cmd_busy && !job.abort && (!aw_valid || m_axi_awready) && room_for_burst &&
      unclaimed >= BUFFER_POINTER_W'(burst_beats);

  // Accept and split commands
  // Under abort, commands and beats are taken and dropped so the source can empty its queue.
  assign cmd.ready = cmd_ready;
  assign cmd_take = cmd.valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy  <= 1'b0;
      cmd_ready <= 1'b0;
    end else begin
      if (job.abort) begin
        cmd_busy <= 1'b0;
      end else if (cmd_take) begin
        cmd_busy <= 1'b1;
      end else if (aw_load && burst_final) begin
        cmd_busy <= 1'b0;
      end
      cmd_ready <= job.abort || !(cmd_busy || cmd_take) || (aw_load && burst_final);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      line_addr    <= cmd.data.addr[AXI_ADDR_W-1:4];
      remaining    <= BEATS_W'((17'(cmd.data.bytes) + 17'd15) >> 4);
      cmd_tx       <= cmd.data.tx;
      cmd_ty       <= cmd.data.ty;
      cmd_job_last <= cmd.data.job_last;
    end else if (aw_load) begin
      line_addr[7:0] <= line_low_next[7:0];
      if (line_low_next[8]) begin
        line_addr[LINE_ADDR_W-1:8] <= line_addr[LINE_ADDR_W-1:8] + PAGE_ADDR_W'(1);
      end
      remaining <= remaining - BEATS_W'(burst_beats);
    end
  end

  // Present the write address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
    end else if (aw_accept) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awaddr <= {line_addr, 4'b0000};
      m_axi_awlen  <= AXI_LEN_W'(burst_beats - BURST_BEATS_W'(1));
    end
  end

  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_DEFAULT;
  assign m_axi_awprot  = '0;

  // Record each burst
  always_ff @(posedge clk) begin
    if (aw_load) begin
      burst_table[alloc_pointer[BURST_INDEX_W-1:0]] <= '{
          last_beat: 4'(burst_beats - BURST_BEATS_W'(1)),
          tx: cmd_tx,
          ty: cmd_ty,
          job_last: cmd_job_last && burst_final
      };
    end
    if (w_last_accept) begin
      burst_time[wdone_pointer[BURST_INDEX_W-1:0]] <= now;
    end
  end

  // Buffer beats
  assign beat.ready = beat_ready;
  assign beat_take = beat.valid && beat_ready;
  assign beat_write = beat_take && !job.abort;
  assign occupancy = write_pointer - read_pointer;
  assign occupancy_next = occupancy + BUFFER_POINTER_W'(beat_write) - BUFFER_POINTER_W'(fetch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_ready <= 1'b0;
    end else begin
      beat_ready <= job.abort || occupancy_next != BUFFER_POINTER_W'(BUFFER_DEPTH);
    end
  end

  dof_rf_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH($bits(slot_t))
  ) u_buffer (
      .clk  (clk),
      .we   (beat_write),
      .waddr(write_pointer[BUFFER_INDEX_W-1:0]),
      .wdata({beat.data.strb, beat.data.data}),
      .re   (fetch),
      .raddr(read_pointer[BUFFER_INDEX_W-1:0]),
      .rdata(read_slot)
  );

  // Fetch beats of accepted bursts
  // The W stage holds three beats, so a fetch is issued while stage and read together hold
  // fewer than three, which keeps one beat per cycle without looking at wready.
  assign fetch = fetch_pointer != accept_pointer &&
      (32'(w_valid) + 32'(stage_count) + 32'(inflight)) < STAGE_DEPTH;
  assign fetch_last = fetch_beat == burst_table[fetch_pointer[BURST_INDEX_W-1:0]].last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      claim_pointer <= '0;
      alloc_pointer <= '0;
      accept_pointer <= '0;
      fetch_pointer <= '0;
      fetch_beat <= '0;
      inflight <= 1'b0;
      inflight_last <= 1'b0;
    end else begin
      if (job.abort) begin
        write_pointer <= claim_pointer;
      end else if (beat_write) begin
        write_pointer <= write_pointer + BUFFER_POINTER_W'(1);
      end
      if (aw_load) begin
        claim_pointer <= claim_pointer + BUFFER_POINTER_W'(burst_beats);
        alloc_pointer <= alloc_pointer + BURST_POINTER_W'(1);
      end
      if (aw_accept) begin
        accept_pointer <= accept_pointer + BURST_POINTER_W'(1);
      end
      if (fetch) begin
        read_pointer <= read_pointer + BUFFER_POINTER_W'(1);
        fetch_beat   <= fetch_last ? 4'd0 : fetch_beat + 4'd1;
        if (fetch_last) begin
          fetch_pointer <= fetch_pointer + BURST_POINTER_W'(1);
        end
      end
      inflight <= fetch;
      inflight_last <= fetch_last;
    end
  end

  // Stage write data
  // Beats that reach the output register under abort carry no strobes; a presented beat is
  // never changed.
  assign w_incoming = '{strb: read_slot.strb, data: read_slot.data, last: inflight_last};
  assign w_pop = w_valid && m_axi_wready;
  assign out_load = (!w_valid || w_pop) && (stage_count != 2'd0 || inflight);
  assign w_last_accept = w_pop && w_out.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      stage_count <= '0;
    end else begin
      if (out_load) begin
        w_valid <= 1'b1;
      end else if (w_pop) begin
        w_valid <= 1'b0;
      end
      if (out_load && stage_count != 2'd0) begin
        stage_count <= stage_count - 2'd1 + 2'(inflight);
      end else if (!out_load) begin
        stage_count <= stage_count + 2'(inflight);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      w_out <= (stage_count != 2'd0) ? stage_queue[0] : w_incoming;
      if (job.abort) begin
        w_out.strb <= '0;
      end
    end
    if (out_load && stage_count != 2'd0) begin
      stage_queue[0] <= (stage_count == 2'd2) ? stage_queue[1] : w_incoming;
      if (stage_count == 2'd2) begin
        stage_queue[1] <= w_incoming;
      end
    end else if (!out_load && inflight) begin
      stage_queue[stage_count[0]] <= w_incoming;
    end
  end

  assign m_axi_wvalid = w_valid;
  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // Take write responses
  assign m_axi_bready = bready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      response_pointer <= '0;
      wdone_pointer <= '0;
    end else begin
      bready <= 1'b1;
      if (b_take) begin
        response_pointer <= response_pointer + BURST_POINTER_W'(1);
      end
      if (w_last_accept) begin
        wdone_pointer <= wdone_pointer + BURST_POINTER_W'(1);
      end
    end
  end

  // Note failed responses
  always_ff @(posedge clk) begin
    if (b_take) begin
      burst_failed[response_pointer[BURST_INDEX_W-1:0]] <= m_axi_bresp[1];
    end
  end

  // Time write responses
  // The oldest burst not yet timed out or answered has the earliest deadline, so one comparator
  // walks the table in order. The ages of that burst and the next are both registered, so the
  // comparator sees a valid age in the cycle after each step and no deadline is passed over.
  assign scan_next = scan_pointer + BURST_POINTER_W'(1);
  assign due_valid = scan_step ? following_valid : scan_valid;
  assign due_elapsed = scan_step ? following_elapsed : scan_elapsed;
  assign timeout_due = due_valid && job.par.wtimeout != '0 && due_elapsed >= job.par.wtimeout;
  assign scan_answered = b_take && response_pointer == scan_pointer;
  assign timeout_fire = timeout_due && !scan_answered;
  assign scan_advance = timeout_fire || scan_answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      scan_pointer <= '0;
      scan_valid <= 1'b0;
      following_valid <= 1'b0;
      scan_step <= 1'b0;
    end else begin
      now <= now + 32'd1;
      if (scan_advance) begin
        scan_pointer <= scan_next;
      end
      scan_valid <= scan_pointer != wdone_pointer;
      following_valid <= scan_pointer != wdone_pointer && scan_next != wdone_pointer;
      scan_step <= scan_advance;
    end
  end

  always_ff @(posedge clk) begin
    scan_elapsed <= now - burst_time[scan_pointer[BURST_INDEX_W-1:0]];
    following_elapsed <= now - burst_time[scan_next[BURST_INDEX_W-1:0]];
  end

  // Report write errors in response order
  // A timeout has the event queue's write port first, so a write error waits in the table
  // until the port is free. A late burst has always timed out before its response arrives, so
  // its write error follows its timeout.
  assign report_ready = report_pointer != response_pointer;
  assign report_failed = burst_failed[report_pointer[BURST_INDEX_W-1:0]];
  assign error_push = report_ready && report_failed && !timeout_fire;
  assign report_step = report_ready && !(report_failed && timeout_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_pointer <= '0;
    end else if (report_step) begin
      report_pointer <= report_pointer + BURST_POINTER_W'(1);
    end
  end

  // Queue error events
  // A burst is issued only while the queue has room for a timeout of every burst not yet
  // scanned and a write error of every burst not yet reported, so no event ever waits for room
  // and bready never drops.
  assign unscanned = alloc_pointer - scan_pointer;
  assign event_room = (EVENT_COUNT_W + 1)'(event_count) + (EVENT_COUNT_W + 1)'(table_used) +
      (EVENT_COUNT_W + 1)'(unscanned) <=
      (EVENT_COUNT_W + 1)'(EVENT_DEPTH - 2);

  always_comb begin
    event_push = 1'b0;
    event_data = '{code: ERR_NONE, tx: '0, ty: '0};
    if (timeout_fire) begin
      event_push = 1'b1;
      event_data = '{
          code: ERR_WTIMEOUT,
          tx: burst_table[scan_pointer[BURST_INDEX_W-1:0]].tx,
          ty: burst_table[scan_pointer[BURST_INDEX_W-1:0]].ty
      };
    end else if (error_push) begin
      event_push = 1'b1;
      event_data = '{
          code: ERR_WRITE,
          tx: burst_table[report_pointer[BURST_INDEX_W-1:0]].tx,
          ty: burst_table[report_pointer[BURST_INDEX_W-1:0]].ty
      };
    end
  end

  dof_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_in_ready),
      .in_data  (event_data),
      .out_valid(wdma_event.valid),
      .out_ready(wdma_event.ready),
      .out_data (wdma_event.data),
      .count    (event_count)
  );

  // Signal the end of the job's writes
  // The pulse waits for the event queue to drain, so the job's error events reach the
  // registers before its completion.
  assign done_ready = job_last_seen && outstanding == '0 && table_used == '0 && event_count == '0 &&
      !event_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_last_seen <= 1'b0;
      writes_done_pulse <= 1'b0;
    end else begin
      writes_done_pulse <= done_ready;
      if (job.start || done_ready) begin
        job_last_seen <= 1'b0;
      end else if (b_take && burst_table[response_pointer[BURST_INDEX_W-1:0]].job_last) begin
        job_last_seen <= 1'b1;
      end
    end
  end

  assign job.writes_done = writes_done_pulse;

  // Report idle
  assign idle = outstanding == '0 && table_used == '0 && !cmd_busy && occupancy == '0 &&
      !w_valid && stage_count == '0 && !inflight && event_count == '0 && !job_last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= idle;
    end
  end

  assign job.wdma_idle = idle_reg;

`ifndef SYNTHESIS
  // Check local invariants
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_in_ready)
  else $error("dof_wdma: error event queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
                   outstanding <= BURST_POINTER_W'(AXI_MAX_OUTSTANDING))
  else $error("dof_wdma: %0d bursts outstanding", outstanding);

  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> response_pointer != wdone_pointer)
  else $error("dof_wdma: write response before the burst's last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
                   response_pointer - report_pointer <= table_used &&
                   scan_pointer - response_pointer <= wdone_pointer - response_pointer)
  else $error("dof_wdma: report or timeout scan out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (EVENT_COUNT_W + 1)'(event_count) + (EVENT_COUNT_W + 1)'(table_used) +
                   (EVENT_COUNT_W + 1)'(unscanned) <= (EVENT_COUNT_W + 1)'(EVENT_DEPTH))
  else $error("dof_wdma: event queue reservation exceeded");

  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= BUFFER_POINTER_W'(BUFFER_DEPTH))
  else $error("dof_wdma: beat buffer overrun");

  assert property (@(posedge clk) disable iff (!rst_n) stage_count <= 2'd2)
  else $error("dof_wdma: W stage overrun");
`endif

endmodule
