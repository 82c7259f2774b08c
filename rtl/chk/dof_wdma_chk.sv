// Write DMA checker

module dof_wdma_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 manager, write
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic                  b_failed,

    // Unit side
    input logic              cmd_valid,
    input logic              cmd_ready,
    input wr_cmd_t           cmd_data,
    input logic              beat_valid,
    input logic              beat_ready,
    input wr_beat_t          beat_data,
    input logic              event_valid,
    input logic              event_ready,
    input err_event_t        event_data,
    input logic              job_start,
    input logic              abort,
    input logic       [31:0] wtimeout,
    input logic              idle,
    input logic              writes_done,
    input logic       [ 4:0] outstanding,
    input logic              event_push,
    input logic              event_accept,
    input err_event_t        event_push_data
);

  int unsigned aw_count;
  int unsigned w_burst_count;
  int unsigned b_count;
  int w_beat;
  int open_bursts;
  logic [AXI_LEN_W-1:0] w_lengths[$];
  logic [AXI_LEN_W-1:0] w_length_front;
  logic w_length_known;
  int command_beats[$];
  logic beat_lasts[$];

  // Track bursts on the address, data and response channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_burst_count <= 0;
      b_count <= 0;
      w_beat <= 0;
      w_lengths.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_count <= aw_count + 1;
        w_lengths.push_back(m_axi_awlen);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_burst_count <= w_burst_count + 1;
          w_beat <= 0;
          if (w_lengths.size() != 0) begin
            void'(w_lengths.pop_front());
          end
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_count <= b_count + 1;
      end
    end
  end

  assign open_bursts = int'(aw_count - b_count);
  always_comb begin
    w_length_known = w_lengths.size() != 0;
    w_length_front = w_length_known ? w_lengths[0] : '0;
  end

  // Match beat last flags with command lengths
  // Beats may run ahead of their command, so both are queued and compared once known.
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      command_beats.delete();
      beat_lasts.delete();
    end else begin
      if (cmd_valid && cmd_ready) begin
        command_beats.push_back((int'(cmd_data.bytes) + 15) / 16);
      end
      if (beat_valid && beat_ready) begin
        beat_lasts.push_back(beat_data.last);
      end
      if (command_beats.size() != 0 && beat_lasts.size() >= command_beats[0]) begin
        for (int index = 0; index < command_beats[0]; index++) begin
          last_ok :
          assert (beat_lasts[index] == (index + 1 == command_beats[0]))
          else
            $error(
                "dof_wdma: beat %0d of a %0d-beat command has last %0d",
                index,
                command_beats[0],
                beat_lasts[index]
            );
        end
        for (int index = 0; index < command_beats[0]; index++) begin
          void'(beat_lasts.pop_front());
        end
        void'(command_beats.pop_front());
      end
    end
  end

  // Follow each burst from its command to its events
  // A burst reaches its deadline WTIMEOUT + 1 cycles after its last beat was accepted and is
  // late unless its response has arrived by then. Timeouts reach the consumer in burst order
  // and write errors in response order.
  localparam int unsigned TILE_BITS = TILE_X_W + TILE_Y_W;

  typedef struct packed {
    logic [TILE_BITS-1:0] tile;
    logic [63:0]          last_cycle;
  } waiting_t;

  typedef struct packed {
    logic [TILE_BITS-1:0] tile;
    int                   timeouts_before;
  } owed_error_t;

  longint unsigned cycle;
  logic [TILE_BITS-1:0] command_tiles[$];
  int command_lengths[$];
  int head_beats_used;
  logic [TILE_BITS-1:0] issued_tiles[$];
  waiting_t waiting[$];
  logic [TILE_BITS-1:0] owed_timeouts[$];
  owed_error_t owed_errors[$];
  int late_answered;
  int timeouts_seen;
  logic aw_take;
  logic w_done;
  logic b_take;
  logic aw_tile_known;
  int aw_beats;
  logic answer_late;
  logic event_take;
  logic timeout_taken;
  logic error_taken;
  logic timeout_pushed;
  logic deadline_due;
  logic [TILE_BITS-1:0] deadline_tile;
  logic timeout_match;
  logic error_match;
  logic error_in_order;
  logic events_complete;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_done = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign aw_tile_known = command_tiles.size() != 0;
  assign aw_beats = int'(m_axi_awlen) + 1;
  assign event_take = event_valid && event_ready;
  assign timeout_taken = event_take && event_data.code == ERR_WTIMEOUT;
  assign error_taken = event_take && event_data.code == ERR_WRITE;
  assign timeout_pushed = event_push && event_push_data.code == ERR_WTIMEOUT;

  // Find the burst at its deadline and compare the events with the oldest owed ones
  always_comb begin
    deadline_due  = 1'b0;
    deadline_tile = '0;
    foreach (waiting[index]) begin
      if (wtimeout != '0 && cycle - waiting[index].last_cycle == longint'(wtimeout) + 1 &&
          !(b_take && index == 0)) begin
        deadline_due  = 1'b1;
        deadline_tile = waiting[index].tile;
      end
    end
    answer_late = waiting.size() != 0 && wtimeout != '0 &&
        cycle - waiting[0].last_cycle > longint'(wtimeout) + 1;
    timeout_match = owed_timeouts.size() != 0 && owed_timeouts[0] == {event_data.tx, event_data.ty};
    error_match = owed_errors.size() != 0 && owed_errors[0].tile == {event_data.tx, event_data.ty};
    error_in_order = owed_errors.size() != 0 && timeouts_seen >= owed_errors[0].timeouts_before;
    events_complete = issued_tiles.size() == 0 && waiting.size() == 0 &&
        owed_timeouts.size() == 0 && owed_errors.size() == 0;
  end

  // Move bursts from command to address, data, response and events
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      command_tiles.delete();
      command_lengths.delete();
      head_beats_used <= 0;
      issued_tiles.delete();
      waiting.delete();
      owed_timeouts.delete();
      owed_errors.delete();
      late_answered <= 0;
      timeouts_seen <= 0;
    end else begin
      cycle <= cycle + 1;

      // Take events at the consumer
      if (timeout_taken && owed_timeouts.size() != 0) begin
        void'(owed_timeouts.pop_front());
        timeouts_seen <= timeouts_seen + 1;
      end
      if (error_taken && owed_errors.size() != 0) begin
        void'(owed_errors.pop_front());
      end

      // Note the burst whose deadline passes unanswered
      if (deadline_due) begin
        owed_timeouts.push_back(deadline_tile);
      end

      // Retire the answered burst
      if (b_take && waiting.size() != 0) begin
        if (b_failed) begin
          owed_errors.push_back('{tile: waiting[0].tile,
                                timeouts_before: answer_late ? late_answered + 1 : 0});
        end
        if (answer_late) begin
          late_answered <= late_answered + 1;
        end
        void'(waiting.pop_front());
      end

      // Start the deadline of a burst at its last beat
      if (w_done && issued_tiles.size() != 0) begin
        waiting.push_back('{tile: issued_tiles[0], last_cycle: cycle});
        void'(issued_tiles.pop_front());
      end

      // Give an issued burst the tile of its command
      if (aw_take && aw_tile_known) begin
        issued_tiles.push_back(command_tiles[0]);
        if (head_beats_used + aw_beats >= command_lengths[0]) begin
          void'(command_tiles.pop_front());
          void'(command_lengths.pop_front());
          head_beats_used <= 0;
        end else begin
          head_beats_used <= head_beats_used + aw_beats;
        end
      end

      // Queue the job's commands
      // The rest of a command is dropped under abort, so the list starts empty at each job.
      if (job_start) begin
        command_tiles.delete();
        command_lengths.delete();
        head_beats_used <= 0;
      end else if (cmd_valid && cmd_ready && !abort) begin
        command_tiles.push_back({cmd_data.tx, cmd_data.ty});
        command_lengths.push_back((int'(cmd_data.bytes) + 15) / 16);
      end
    end
  end

  // Check reset outputs
  // The top level holds the ports low during reset; one reset edge must clear them here.
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("dof_wdma: AXI handshake left high by reset");

  // Check address channel
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("dof_wdma: AW dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == AXI_SIZE_16B &&
                   m_axi_awburst == AXI_BURST_INCR && m_axi_awcache == AXI_CACHE_DEFAULT &&
                   m_axi_awprot == '0)
  else $error("dof_wdma: AW attributes");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS) &&
                   m_axi_awaddr[3:0] == 4'd0 &&
                   9'(m_axi_awaddr[11:4]) + 9'(m_axi_awlen) < 9'd256)
  else $error("dof_wdma: burst %0h len %0d too long or across 4 KB", m_axi_awaddr, m_axi_awlen);

  // Check data channel
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("dof_wdma: W dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_burst_count < aw_count)
  else $error("dof_wdma: W beat ahead of its address");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && w_length_known |-> m_axi_wlast == (w_beat == int'(w_length_front)))
  else $error("dof_wdma: WLAST on beat %0d of a %0d-beat burst", w_beat, w_length_front + 1);

  // Check outstanding bursts
  assert property (@(posedge clk) disable iff (!rst_n)
                   open_bursts >= 0 && open_bursts <= int'(AXI_MAX_OUTSTANDING))
  else $error("dof_wdma: %0d bursts outstanding", open_bursts);

  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(outstanding) <= AXI_MAX_OUTSTANDING && int'(outstanding) >= open_bursts)
  else $error("dof_wdma: outstanding count %0d, bus shows %0d", outstanding, open_bursts);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_count < w_burst_count)
  else $error("dof_wdma: write response without a completed burst");

  assert property (@(posedge clk) disable iff (!rst_n) open_bursts > 0 |-> m_axi_bready)
  else $error("dof_wdma: bready low with a burst outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> open_bursts == 0 && outstanding == '0)
  else $error("dof_wdma: idle with %0d bursts outstanding", open_bursts);

  assert property (@(posedge clk) disable iff (!rst_n) writes_done |-> open_bursts == 0)
  else $error("dof_wdma: writes_done with bursts outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) writes_done |=> !writes_done)
  else $error("dof_wdma: writes_done longer than one cycle");

  // Check the unit streams
  // A source may withdraw its command or beat once the job is aborted.
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ))
  else $error("dof_wdma: command dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ))
  else $error("dof_wdma: beat dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid |-> cmd_data.bytes >= 16'd8 && cmd_data.bytes[2:0] == 3'd0 &&
                   cmd_data.addr[3:0] == 4'd0)
  else $error("dof_wdma: command of %0d bytes at %0h", cmd_data.bytes, cmd_data.addr);

  assert property (@(posedge clk) disable iff (!rst_n)
                   event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ))
  else $error("dof_wdma: event dropped or changed before ready");

  // Check the timeout and write-error events
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && m_axi_awready |-> aw_tile_known)
  else $error("dof_wdma: burst issued without a command");

  assert property (@(posedge clk) disable iff (!rst_n) deadline_due |-> timeout_pushed && {event_push_data.tx, event_push_data.ty} == deadline_tile)
  else $error("dof_wdma: late burst not reported in its deadline cycle");

  assert property (@(posedge clk) disable iff (!rst_n) timeout_pushed |-> deadline_due)
  else $error("dof_wdma: timeout pushed with no burst at its deadline");

  assert property (@(posedge clk) disable iff (!rst_n) timeout_taken |-> timeout_match)
  else
    $error(
        "dof_wdma: timeout of tile (%0d, %0d) names no late burst", event_data.tx, event_data.ty
    );

  assert property (@(posedge clk) disable iff (!rst_n) error_taken |-> error_match)
  else
    $error(
        "dof_wdma: write error of tile (%0d, %0d) names no failed burst",
        event_data.tx,
        event_data.ty
    );

  assert property (@(posedge clk) disable iff (!rst_n) error_taken |-> error_in_order)
  else $error("dof_wdma: write error of a late burst ahead of its timeout");

  assert property (@(posedge clk) disable iff (!rst_n) event_take |-> timeout_taken || error_taken)
  else $error("dof_wdma: event of code %0d", event_data.code);

  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_accept)
  else $error("dof_wdma: error event dropped by a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) writes_done || idle |-> events_complete)
  else $error("dof_wdma: job ended with a late or failed burst not reported");

endmodule
