// Read DMA checker

module dof_rdma_chk
  import dof_pkg::*;
  import dof_rdma_pkg::*;
#(
    parameter  int unsigned DEPTH  = BUFFER_DEPTH,
    localparam int unsigned SLOT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic rdma_idle,

    // Streams
    input logic     cmd_valid,
    input logic     cmd_ready,
    input rd_cmd_t  cmd_data,
    input logic     beat_valid,
    input logic     beat_ready,
    input rd_beat_t beat_data,
    input logic     check_cmd_valid,
    input logic     check_cmd_ready,
    input rd_cmd_t  check_cmd_data,
    input logic     check_beat_valid,
    input logic     check_beat_ready,
    input rd_beat_t check_beat_data,

    // AXI read channels
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic                  m_axi_rlast,

    // Internal accounting
    input logic                  burst_load,
    input logic                  retire,
    input logic [INFLIGHT_W-1:0] inflight,
    input logic [    SLOT_W-1:0] slots_free,
    input logic                  buffer_re,
    input logic [   SOURCES-1:0] row_ready,
    input logic [   SOURCES-1:0] row_take
);

  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned PAGE_BEATS = 4096 / AXI_BEAT_BYTES;

  typedef struct {
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    int                  row_beats;
    int                  beats;
  } check_cmd_t;

  typedef struct {
    longint unsigned base;
    longint unsigned stride;
    int              row_bytes;
    int              rows;
  } loader_cmd_t;

  logic ar_take;
  logic r_take;
  int ar_lengths[$];
  int head_beat;
  int head_length;
  int beats_owed;
  int accepted;
  int completed;
  int completed_q;
  int loaded;
  int retired;
  int received_unread;
  int outstanding;
  check_cmd_t check_cmds[$];
  check_cmd_t check_head;
  int check_beat_index;
  logic check_head_valid;
  logic loader_waited;
  logic loader_waited_taken;
  loader_cmd_t loader_cmds[$];
  int loader_row_index;
  logic splitting_loader;
  int loader_bursts_left;
  logic check_waits;
  logic check_waited;
  int wait_bound;
  int wait_bursts;
  int wait_bound_now;
  int wait_bursts_now;

  // Count the bursts of one row
  // Bursts are at most 16 beats long and cut only at a 4 KB page, so every page segment of the
  // row splits into whole 16-beat bursts and one shorter one.
  function automatic int row_bursts(input longint unsigned address, input int bytes);
    longint unsigned first_beat;
    longint unsigned last_beat;
    int bursts;
    first_beat = address / longint'(AXI_BEAT_BYTES);
    last_beat = (address + longint'(bytes) - 1) / longint'(AXI_BEAT_BYTES);
    bursts = 0;
    while (first_beat <= last_beat) begin
      longint unsigned page_last;
      longint unsigned segment_last;
      page_last = (first_beat / longint'(PAGE_BEATS) + 1) * longint'(PAGE_BEATS) - 1;
      segment_last = (page_last < last_beat) ? page_last : last_beat;
      bursts += int'((segment_last - first_beat + longint'(BURST_BEATS)) / longint'(BURST_BEATS));
      first_beat = segment_last + 1;
    end
    return bursts;
  endfunction

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign outstanding = accepted - completed;

  always_comb begin
    head_length = (ar_lengths.size() != 0) ? ar_lengths[0] : 0;
    check_head_valid = check_cmds.size() != 0;
    check_head = check_head_valid ? check_cmds[0] : '{tx: '0, ty: '0, row_beats: 0, beats: 0};
  end

  // Note a loader beat that waited for ready and then left
  always @(posedge clk) begin
    if (!rst_n) begin
      loader_waited <= 1'b0;
      loader_waited_taken <= 1'b0;
    end else begin
      loader_waited_taken <= beat_valid && beat_ready && loader_waited;
      if (beat_valid && beat_ready) begin
        loader_waited <= 1'b0;
      end else if (beat_valid) begin
        loader_waited <= 1'b1;
      end
    end
  end

  // Model the loader's rows and the bursts left of the row being split
  // Abort drops the loader's commands, so the model starts again empty.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      loader_cmds.delete();
      loader_row_index   <= 0;
      splitting_loader   <= 1'b0;
      loader_bursts_left <= 0;
    end else begin
      if (row_take[SOURCE_LOADER] && loader_cmds.size() != 0) begin
        loader_cmd_t head;
        head = loader_cmds[0];
        splitting_loader <= 1'b1;
        loader_bursts_left <= row_bursts(
            head.base + longint'(loader_row_index) * head.stride, head.row_bytes
        );
        if (loader_row_index == head.rows - 1) begin
          void'(loader_cmds.pop_front());
          loader_row_index <= 0;
        end else begin
          loader_row_index <= loader_row_index + 1;
        end
      end else if (row_take[SOURCE_CHECK]) begin
        splitting_loader   <= 1'b0;
        loader_bursts_left <= 0;
      end else if (burst_load && splitting_loader) begin
        loader_bursts_left <= loader_bursts_left - 1;
      end
      if (cmd_valid && cmd_ready && cmd_data.rows != '0 && cmd_data.row_bytes != '0) begin
        loader_cmds.push_back('{base: longint'(cmd_data.base), stride: longint'(cmd_data.stride),
                              row_bytes: int'(cmd_data.row_bytes), rows: int'(cmd_data.rows)});
      end
    end
  end

  // Measure the wait of a check row
  // A check row or command waits from the first cycle it is offered until its row is taken. Over
  // that time only the rest of the loader row being split may load bursts.
  assign check_waits = (check_cmd_valid || row_ready[SOURCE_CHECK]) && !row_take[SOURCE_CHECK] &&
      !abort;
  assign wait_bound_now = check_waited ? wait_bound : (splitting_loader ? loader_bursts_left : 0);
  assign wait_bursts_now = (check_waited ? wait_bursts : 0) + int'(burst_load && splitting_loader);

  always @(posedge clk) begin
    if (!rst_n) begin
      check_waited <= 1'b0;
      wait_bound   <= 0;
      wait_bursts  <= 0;
    end else begin
      check_waited <= check_waits;
      wait_bound   <= wait_bound_now;
      wait_bursts  <= wait_bursts_now;
    end
  end

  // Model check commands in order
  // Abort drops every check command, queued or partly read.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      check_cmds.delete();
      check_beat_index <= 0;
    end else begin
      if (check_beat_valid && check_beat_ready && check_head_valid) begin
        if (check_beat_index == check_head.beats - 1) begin
          void'(check_cmds.pop_front());
          check_beat_index <= 0;
        end else begin
          check_beat_index <= check_beat_index + 1;
        end
      end
      if (check_cmd_valid && check_cmd_ready && check_cmd_data.rows != '0 &&
          check_cmd_data.row_bytes != '0) begin
        check_cmds.push_back(
            '{tx: check_cmd_data.tx, ty: check_cmd_data.ty,
            row_beats: int'(check_cmd_data.row_bytes) / AXI_BEAT_BYTES,
            beats: int'(check_cmd_data.rows) * (int'(check_cmd_data.row_bytes) / AXI_BEAT_BYTES)});
      end
    end
  end

  // Model bursts at the ports
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_lengths.delete();
      head_beat <= 0;
      beats_owed <= 0;
      accepted <= 0;
      completed <= 0;
      completed_q <= 0;
      loaded <= 0;
      retired <= 0;
      received_unread <= 0;
    end else begin
      if (r_take && ar_lengths.size() != 0) begin
        if (head_beat == ar_lengths[0]) begin
          void'(ar_lengths.pop_front());
          head_beat <= 0;
          completed <= completed + 1;
        end else begin
          head_beat <= head_beat + 1;
        end
      end
      if (ar_take) begin
        ar_lengths.push_back(int'(m_axi_arlen));
        accepted <= accepted + 1;
      end
      beats_owed <= beats_owed + (ar_take ? int'(m_axi_arlen) + 1 : 0) - (r_take ? 1 : 0);
      completed_q <= completed;
      loaded <= loaded + (burst_load ? 1 : 0);
      retired <= retired + (retire ? 1 : 0);
      received_unread <= received_unread + (r_take ? 1 : 0) - (buffer_re ? 1 : 0);
    end
  end

  // Check reset values
  assert property (@(posedge clk) !rst_n |=>
                   !m_axi_arvalid && !m_axi_rready && !beat_valid && !cmd_ready &&
                   !check_beat_valid && !check_cmd_ready && rdma_idle)
  else $error("dof_rdma: valid or ready output high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_arvalid,
        m_axi_rready,
        beat_valid,
        cmd_ready,
        check_beat_valid,
        check_cmd_ready,
        rdma_idle
      }
  ))
  else $error("dof_rdma: control output unknown");

  // Check the read address channel
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
  else $error("dof_rdma: ARVALID dropped before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("dof_rdma: AR payload changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arsize == AXI_SIZE_16B &&
                   m_axi_arburst == AXI_BURST_INCR && m_axi_arcache == AXI_CACHE_DEFAULT &&
                   m_axi_arprot == 3'b000 && m_axi_araddr[3:0] == 4'h0)
  else $error("dof_rdma: AR fixed field wrong at %0h", m_axi_araddr);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15)
  else $error("dof_rdma: ARLEN %0d above 15", m_axi_arlen);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> 9'(m_axi_araddr[11:4]) + 9'(m_axi_arlen[3:0]) <= 9'd255)
  else $error("dof_rdma: burst at %0h of %0d beats crosses 4 KB", m_axi_araddr, m_axi_arlen + 1);

  // Check abort
  assert property (@(posedge clk) disable iff (!rst_n) abort && !m_axi_arvalid |=> !m_axi_arvalid)
  else $error("dof_rdma: read address raised under abort");

  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !burst_load)
  else $error("dof_rdma: burst loaded under abort");

  // Check outstanding bursts
  assert property (@(posedge clk) disable iff (!rst_n)
                   outstanding >= 0 && outstanding <= int'(AXI_MAX_OUTSTANDING))
  else $error("dof_rdma: %0d bursts outstanding", outstanding);

  assert property (@(posedge clk) disable iff (!rst_n) outstanding != 0 |-> m_axi_rready)
  else $error("dof_rdma: RREADY low with %0d bursts outstanding", outstanding);

  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> beats_owed > 0)
  else $error("dof_rdma: read beat with no burst outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
                   r_take |-> m_axi_rlast == (head_beat == head_length))
  else $error("dof_rdma: RLAST on beat %0d of a %0d-beat burst", head_beat, head_length + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
                   received_unread <= int'(DEPTH) - int'(slots_free))
  else
    $error(
        "dof_rdma: %0d beats held with %0d slots reserved",
        received_unread,
        int'(DEPTH) - int'(slots_free)
    );

  assert property (@(posedge clk) disable iff (!rst_n) int'(slots_free) <= int'(DEPTH))
  else $error("dof_rdma: %0d free slots", slots_free);

  // Check that every burst retires exactly once
  assert property (@(posedge clk) disable iff (!rst_n) loaded - accepted == int'(m_axi_arvalid))
  else $error("dof_rdma: %0d bursts loaded, %0d accepted", loaded, accepted);

  assert property (@(posedge clk) disable iff (!rst_n) loaded - retired == int'(inflight))
  else $error("dof_rdma: %0d loaded, %0d retired, %0d in flight", loaded, retired, inflight);

  assert property (@(posedge clk) disable iff (!rst_n) retired == completed_q)
  else $error("dof_rdma: %0d bursts retired, %0d completed at the port", retired, completed_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rdma_idle |-> inflight == '0 && outstanding == 0 && !m_axi_arvalid &&
                   !beat_valid && !check_beat_valid && row_ready == '0 &&
                   int'(slots_free) == int'(DEPTH))
  else $error("dof_rdma: idle with work in flight");

  // Check the command stream
  // A source may withdraw its command once the job is aborted.
  assert property (@(posedge clk) disable iff (!rst_n || abort) cmd_valid && !cmd_ready |=> cmd_valid)
  else $error("dof_rdma: command valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n || abort) cmd_valid && !cmd_ready |=> $stable(
      cmd_data
  ))
  else $error("dof_rdma: command changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd_ready && !abort |->
                   cmd_data.rows != '0 && cmd_data.row_bytes != '0 &&
                   32'(cmd_data.row_bytes) <= ROW_BYTES_MAX)
  else $error("dof_rdma: command with %0d rows of %0d bytes", cmd_data.rows, cmd_data.row_bytes);

  // Check the beat stream
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid)
  else $error("dof_rdma: beat valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> $stable(
      beat_data
  ))
  else $error("dof_rdma: beat changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid |-> beat_data.nbytes != '0 && beat_data.nbytes <= 5'd16 &&
                   (beat_data.nbytes == 5'd16 || beat_data.row_last) &&
                   (beat_data.row_last || !beat_data.cmd_last))
  else
    $error(
        "dof_rdma: beat with %0d bytes, row_last %0d, cmd_last %0d",
        beat_data.nbytes,
        beat_data.row_last,
        beat_data.cmd_last
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd_ready && !abort |-> cmd_data.stream != STREAM_CHECK)
  else $error("dof_rdma: loader command on the check stream");

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_data.stream != STREAM_CHECK)
  else $error("dof_rdma: check beat on the loader stream");

  // Check the check command stream
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_cmd_valid && !check_cmd_ready |=> check_cmd_valid)
  else $error("dof_rdma: check command valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_cmd_valid && !check_cmd_ready |=> $stable(
      check_cmd_data
  ))
  else $error("dof_rdma: check command changed while waiting");

  // Check beats pass unaligned, so a check command must be whole aligned beats.
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_cmd_valid && check_cmd_ready && !abort |->
                   check_cmd_data.stream == STREAM_CHECK && check_cmd_data.rows != '0 &&
                   check_cmd_data.row_bytes != '0 && 32'(check_cmd_data.row_bytes) <= ROW_BYTES_MAX &&
                   check_cmd_data.base[3:0] == 4'h0 && check_cmd_data.row_bytes[3:0] == 4'h0 &&
                   (check_cmd_data.rows == 1 || check_cmd_data.stride[3:0] == 4'h0))
  else
    $error(
        "dof_rdma: check command of stream %0d at %0h with %0d rows of %0d bytes",
        check_cmd_data.stream,
        check_cmd_data.base,
        check_cmd_data.rows,
        check_cmd_data.row_bytes
    );

  // Check the check beat stream
  // The check stream's sink keeps ready high, so a check beat never blocks a loader beat
  // behind it in AXI order.
  assert property (@(posedge clk) disable iff (!rst_n) check_beat_valid |-> check_beat_ready)
  else $error("dof_rdma: check beat refused");

  assert property (@(posedge clk) disable iff (!rst_n)
                   check_beat_valid |-> check_beat_data.stream == STREAM_CHECK &&
                   check_beat_data.nbytes == 5'd16)
  else
    $error(
        "dof_rdma: check beat of stream %0d with %0d bytes",
        check_beat_data.stream,
        check_beat_data.nbytes
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   check_beat_valid && check_beat_data.err |-> check_beat_data.data == '0)
  else $error("dof_rdma: failed check beat with data");

  assert property (@(posedge clk) disable iff (!rst_n || abort) check_beat_valid |-> check_head_valid)
  else $error("dof_rdma: check beat with no check command");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_beat_valid && check_head_valid |->
                   check_beat_data.tx == check_head.tx && check_beat_data.ty == check_head.ty)
  else
    $error(
        "dof_rdma: check beat of tile %0d,%0d, its command's tile is %0d,%0d",
        check_beat_data.tx,
        check_beat_data.ty,
        check_head.tx,
        check_head.ty
    );

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_beat_valid && check_head_valid |->
                   check_beat_data.cmd_last == (check_beat_index == check_head.beats - 1) &&
                   check_beat_data.row_last == ((check_beat_index + 1) % check_head.row_beats == 0))
  else
    $error(
        "dof_rdma: check beat %0d of %0d with row_last %0d, cmd_last %0d",
        check_beat_index,
        check_head.beats,
        check_beat_data.row_last,
        check_beat_data.cmd_last
    );

  // Check the issue priority
  // Sources change between rows, so no loader row may be taken while a check row or command
  // waits.
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_take[SOURCE_LOADER] |->
                   !row_ready[SOURCE_CHECK] && !row_take[SOURCE_CHECK] && !check_cmd_valid)
  else $error("dof_rdma: loader row started while a check row was ready");

  assert property (@(posedge clk) disable iff (!rst_n) abort |-> row_take == '0)
  else $error("dof_rdma: row started under abort");

  // Check the wait of a check row
  // While a check row waits, the loader may load only the bursts left of the row it is splitting,
  // at most nine for the longest row at the top level (a prior row of 256 records, 129 beats when
  // unaligned). The check row's data then also waits for the bursts already in flight, because
  // reads return in order.
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_waits |-> wait_bursts_now <= wait_bound_now)
  else
    $error(
        "dof_rdma: %0d loader bursts loaded while a check row waits behind %0d",
        wait_bursts_now,
        wait_bound_now
    );

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   burst_load && splitting_loader |-> loader_bursts_left > 0)
  else $error("dof_rdma: loader burst beyond the bursts of its row");

  // Cover an error beat and a full set of outstanding bursts
  cov_rdma_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_ready && beat_data.err);

  cov_rdma_check_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n) check_beat_valid && check_beat_data.err);

  // Cover a check row that waits for a loader row and a check beat right behind a stalled
  // loader beat
  cov_rdma_check_row_waits :
  cover property (@(posedge clk) disable iff (!rst_n || abort)
                  row_ready[SOURCE_CHECK] && !row_take[SOURCE_CHECK]);

  cov_rdma_check_behind_loader :
  cover property (@(posedge clk) disable iff (!rst_n || abort)
                  check_beat_valid && loader_waited_taken);

  cov_rdma_all_bursts_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) int'(inflight) == int'(AXI_MAX_OUTSTANDING));

endmodule
