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
  logic [QUEUE_W-1:0] length_queue[AXI_MAX_OUTSTANDING];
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

  // Reach several open bursts and an abort that completes them
  cover property (@(posedge clk) checking && open_bursts == COUNT_W'(4));
  cover property (@(posedge clk) checking && abort_q && open_bursts == COUNT_W'(1) && b_take);

endmodule
