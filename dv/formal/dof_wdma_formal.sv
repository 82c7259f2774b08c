// Write DMA burst accounting formal harness

module dof_wdma_formal
  import dof_pkg::*;
#(
    parameter logic [31:0] WTIMEOUT = 32'd0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            start,
    input logic            abort,
    input logic     [31:0] wtimeout,
    input logic            cmd_valid,
    input wr_cmd_t         cmd_data,
    input logic            beat_valid,
    input wr_beat_t        beat_data,
    input logic            event_ready,
    input logic            awready,
    input logic            wready,
    input logic            bvalid,
    input logic     [ 1:0] bresp
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned OWED_W = 12;

  // Start in reset
  logic reset_seen;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) reset_seen || !rst_n);

  logic checking;
  assign checking = reset_seen && rst_n;

  // Unit under test
  dof_job_if job (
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

  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;

  always_comb begin
    job.start = start;
    job.job = '0;
    job.par = '0;
    job.par.wtimeout = WTIMEOUT;
    job.abort = abort;
  end

  assign cmd.valid = cmd_valid;
  assign cmd.data = cmd_data;
  assign beat.valid = beat_valid;
  assign beat.data = beat_data;
  assign wdma_event.ready = event_ready;

  dof_wdma u_wdma (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .cmd          (cmd),
      .beat         (beat),
      .wdma_event   (wdma_event),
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
      .m_axi_bid    ('0),
      .m_axi_bresp  (bresp)
  );

  // Offer legal commands and only the beats they announce
  logic cmd_take;
  logic beat_take;
  logic cmd_wait_q;
  wr_cmd_t cmd_data_q;
  logic [OWED_W-1:0] beats_owed;

  assign cmd_take  = cmd_valid && cmd.ready;
  assign beat_take = beat_valid && beat.ready;

  always_ff @(posedge clk) begin
    cmd_wait_q <= checking && cmd_valid && !cmd.ready;
    cmd_data_q <= cmd_data;
  end

  assume property (@(posedge clk) !cmd_wait_q || abort || (cmd_valid && cmd_data == cmd_data_q));
  // Small commands and a 64 KB address window keep the bounded proof deep enough
  assume property (@(posedge clk) !cmd_valid || (cmd_data.bytes[2:0] == 3'd0 && cmd_data.bytes != '0 &&
                                                 cmd_data.bytes <= 16'd512 && cmd_data.addr[3:0] == 4'd0 &&
                                                 cmd_data.addr[AXI_ADDR_W-1:16] == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= '0;
    end else begin
      beats_owed <= beats_owed + (cmd_take ? OWED_W'((cmd_data.bytes + 16'd15) >> 4) : '0) -
          OWED_W'(beat_take);
    end
  end

  assume property (@(posedge clk) !beat_valid || beats_owed != '0);

  // Send no command after the job's last until the next job starts
  logic last_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      last_taken <= 1'b0;
    end else if (cmd_take && cmd_data.job_last) begin
      last_taken <= 1'b1;
    end
  end

  // Run one job at a time
  // A job ends with writes_done, or when an abort finds the unit idle.
  logic job_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
    end else if (start) begin
      job_active <= 1'b1;
    end else if (job.writes_done || (abort && job.wdma_idle)) begin
      job_active <= 1'b0;
    end
  end

  assume property (@(posedge clk) !cmd_valid || (job_active && !last_taken));
  assume property (@(posedge clk) !start || !job_active);
  assume property (@(posedge clk) !abort || job_active);

  // Hold abort until the unit is idle, and start only between jobs
  logic abort_q;

  always_ff @(posedge clk) begin
    abort_q <= checking && abort;
  end

  assume property (@(posedge clk) !abort_q || abort || job.wdma_idle);
  assume property (@(posedge clk) !start || !abort);

  // Count bursts at the port
  // The subordinate answers a burst only after its address and its last data beat.
  logic aw_take;
  logic w_take;
  logic w_done;
  logic b_take;
  logic [COUNT_W-1:0] open_bursts;
  logic [COUNT_W-1:0] unanswered;
  logic [COUNT_W-1:0] data_ahead;
  logic [AXI_MAX_OUTSTANDING-1:0][QUEUE_W-1:0] length_queue;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [QUEUE_W-1:0] beat_count;
  logic [QUEUE_W-1:0] head_length;

  assign aw_take = awvalid && awready;
  assign w_take = wvalid && wready;
  assign w_done = w_take && wlast;
  assign b_take = bvalid && bready;
  assign head_length = length_queue[queue_head];

  assume property (@(posedge clk) !bvalid || unanswered != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts <= '0;
      unanswered  <= '0;
      data_ahead  <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      beat_count  <= '0;
    end else begin
      open_bursts <= open_bursts + COUNT_W'(aw_take) - COUNT_W'(b_take);
      unanswered  <= unanswered + COUNT_W'(w_done) - COUNT_W'(b_take);
      data_ahead  <= data_ahead + COUNT_W'(aw_take) - COUNT_W'(w_done);
      if (aw_take) begin
        length_queue[queue_tail] <= QUEUE_W'(awlen);
        queue_tail <= queue_tail + QUEUE_W'(1);
      end
      if (w_take) begin
        beat_count <= wlast ? '0 : beat_count + QUEUE_W'(1);
      end
      if (w_done) begin
        queue_head <= queue_head + QUEUE_W'(1);
      end
    end
  end

  // Check the outstanding count
  assert property (@(posedge clk) !checking || open_bursts <= COUNT_W'(AXI_MAX_OUTSTANDING));
  assert property (@(posedge clk) !checking ||
                   COUNT_W'(u_wdma.outstanding) == open_bursts + COUNT_W'(awvalid));
  assert property (@(posedge clk) !checking || !awvalid || awlen <= AXI_LEN_W'(AXI_MAX_BEATS - 1));

  // Check that data follows its address and ends on the burst's last beat
  assert property (@(posedge clk) !checking || !wvalid || data_ahead != '0);
  assert property (@(posedge clk) !checking || !wvalid || wlast == (beat_count == head_length));
  assert property (@(posedge clk) !checking || unanswered <= open_bursts);

  // Check that every burst is answered once before the job's writes end
  assert property (@(posedge clk) !checking || open_bursts == '0 || bready);
  assert property (@(posedge clk) !checking || !job.writes_done || (open_bursts == '0 && !awvalid));
  assert property (@(posedge clk) !checking || !job.wdma_idle || (open_bursts == '0 && !awvalid));

  // Tie the unit's pointers to the bursts at the port
  // These invariants make the accounting inductive, so the proof holds at any depth and covers
  // 16 outstanding bursts.
  logic [4:0] alloc_pointer;
  logic [4:0] accept_pointer;
  logic [4:0] fetch_pointer;
  logic [4:0] wdone_pointer;
  logic [4:0] response_pointer;

  assign alloc_pointer = u_wdma.alloc_pointer;
  assign accept_pointer = u_wdma.accept_pointer;
  assign fetch_pointer = u_wdma.fetch_pointer;
  assign wdone_pointer = u_wdma.wdone_pointer;
  assign response_pointer = u_wdma.response_pointer;

  // Take pointer distances at the pointer width before widening them
  logic [4:0] accepted_open;
  logic [4:0] data_done_open;
  logic [4:0] fetched_ahead;

  assign accepted_open  = accept_pointer - response_pointer;
  assign data_done_open = wdone_pointer - response_pointer;
  assign fetched_ahead  = fetch_pointer - wdone_pointer;

  assert property (@(posedge clk) !checking || alloc_pointer - accept_pointer == 5'(awvalid));
  assert property (@(posedge clk) !checking || u_wdma.outstanding <= 5'(AXI_MAX_OUTSTANDING));
  assert property (@(posedge clk) !checking || COUNT_W'(accepted_open) == open_bursts);
  assert property (@(posedge clk) !checking || COUNT_W'(data_done_open) == unanswered);
  assert property (@(posedge clk) !checking || open_bursts == unanswered + data_ahead);
  assert property (@(posedge clk) !checking ||
                   (queue_tail == accept_pointer[3:0] && queue_head == wdone_pointer[3:0]));
  assert property (@(posedge clk) !checking || COUNT_W'(fetched_ahead) <= data_ahead);
  assert property (@(posedge clk) !checking || u_wdma.bready ||
                   (open_bursts == '0 && !awvalid && !u_wdma.cmd_busy));
  assert property (@(posedge clk) !checking || !u_wdma.cmd_busy || u_wdma.remaining != '0);
  assert property (@(posedge clk) !checking || !u_wdma.cmd_ready || !u_wdma.cmd_busy);
  assert property (@(posedge clk) !checking || !u_wdma.cmd_busy || !u_wdma.cmd_job_last ||
                   last_taken);
  assert property (@(posedge clk) !checking || job_active ||
                   (open_bursts == '0 && !awvalid && !u_wdma.cmd_busy && !u_wdma.job_last_seen &&
                    !job.writes_done));
  assert property (@(posedge clk) !checking || !u_wdma.idle_reg || (open_bursts == '0 && !awvalid));
  assert property (@(posedge clk) !checking || !job.writes_done ||
                   (open_bursts == '0 && !awvalid && !u_wdma.cmd_busy));
  assert property (@(posedge clk) !checking || !u_wdma.job_last_seen ||
                   (!u_wdma.cmd_busy && !awvalid && last_taken));

  // Follow burst lengths through the table
  for (genvar entry = 0; entry < AXI_MAX_OUTSTANDING; entry++) begin : g_entry
    logic [QUEUE_W-1:0] offset;
    logic [QUEUE_W-1:0] age;
    logic [3:0] held_length;
    logic [3:0] sent_length;
    logic held_last;
    logic allocated;

    assign offset = QUEUE_W'(entry) - queue_head;
    assign age = QUEUE_W'(entry) - response_pointer[3:0];
    assign held_length = u_wdma.burst_table[entry].last_beat;
    assign sent_length = length_queue[entry];
    assign held_last = u_wdma.burst_table[entry].job_last;
    assert property (@(posedge clk) !checking || COUNT_W'(offset) >= data_ahead ||
                     held_length == sent_length);
    assert property (@(posedge clk) !checking || !awvalid || QUEUE_W'(entry) != queue_tail ||
                     held_length == awlen[3:0]);
    // A burst that ends the job is the newest, with nothing left to split
    assign allocated = COUNT_W'(age) < open_bursts + COUNT_W'(awvalid);
    assert property (@(posedge clk) !checking || !allocated || !held_last ||
                     (!u_wdma.cmd_busy && last_taken &&
                      QUEUE_W'(entry) == alloc_pointer[3:0] - QUEUE_W'(1)));
  end

  // Follow the beats between the buffer read and the port
  // Oldest first, the beats are the output register, the two stage entries and the read in
  // flight. Walking the bursts from the head must give each its last flag and end on the
  // fetch position.
  logic [2:0] pipe_count;
  logic [3:0] pipe_last;
  logic [3:0] want_last;
  logic [QUEUE_W-1:0] walk_burst;
  logic [QUEUE_W-1:0] walk_beat;
  logic [QUEUE_W-1:0] fetch_length;

  assign fetch_length = length_queue[fetch_pointer[3:0]];
  assign pipe_count   = 3'(u_wdma.w_valid) + 3'(u_wdma.stage_count) + 3'(u_wdma.inflight);
  always_comb begin
    pipe_last = '0;
    pipe_last[0] = u_wdma.w_valid ? u_wdma.w_out.last : u_wdma.inflight_last;
    pipe_last[1] = (u_wdma.stage_count >= 2'd1) ? u_wdma.stage_queue[0].last : u_wdma.inflight_last;
    pipe_last[2] = (u_wdma.stage_count == 2'd2) ? u_wdma.stage_queue[1].last : u_wdma.inflight_last;
    pipe_last[3] = u_wdma.inflight_last;
    want_last = '0;
    walk_burst = queue_head;
    walk_beat = beat_count;
    for (int index = 0; index < 4; index++) begin
      if (3'(index) < pipe_count) begin
        want_last[index] = walk_beat == length_queue[walk_burst];
        if (want_last[index]) begin
          walk_burst = walk_burst + QUEUE_W'(1);
          walk_beat  = '0;
        end else begin
          walk_beat = walk_beat + QUEUE_W'(1);
        end
      end
    end
  end

  assert property (@(posedge clk) !checking || pipe_count <= 3'd3);
  assert property (@(posedge clk) !checking || u_wdma.stage_count == '0 || u_wdma.w_valid);
  assert property (@(posedge clk) !checking ||
                   (pipe_last & ((4'd1 << pipe_count) - 4'd1)) == want_last);
  assert property (@(posedge clk) !checking || walk_burst == fetch_pointer[3:0]);
  assert property (@(posedge clk) !checking || walk_beat == u_wdma.fetch_beat);
  assert property (@(posedge clk) !checking || u_wdma.fetch_beat == '0 ||
                   fetch_pointer != accept_pointer);
  assert property (@(posedge clk) !checking || fetch_pointer == accept_pointer ||
                   u_wdma.fetch_beat <= fetch_length);

  // Check that a presented address stays until taken, abort or not
  logic aw_wait_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [AXI_LEN_W-1:0] awlen_q;

  always_ff @(posedge clk) begin
    aw_wait_q <= checking && awvalid && !awready;
    awaddr_q  <= awaddr;
    awlen_q   <= awlen;
  end

  assert property (@(posedge clk) !checking || !aw_wait_q ||
                   (awvalid && awaddr == awaddr_q && awlen == awlen_q));

  // Reach 16 open bursts and an abort that completes them
  cover property (@(posedge clk) checking && open_bursts == COUNT_W'(AXI_MAX_OUTSTANDING));
  cover property (@(posedge clk) checking && abort_q && open_bursts == COUNT_W'(1) && b_take);

endmodule
