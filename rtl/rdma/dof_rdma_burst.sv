// Read DMA burst generator

module dof_rdma_burst
  import dof_pkg::*;
  import dof_rdma_pkg::*;
#(
    parameter  int unsigned DEPTH  = BUFFER_DEPTH,
    localparam int unsigned SLOT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Loader and check commands
    input  logic    loader_cmd_valid,
    output logic    loader_cmd_ready,
    input  rd_cmd_t loader_cmd_data,
    input  logic    check_cmd_valid,
    output logic    check_cmd_ready,
    input  rd_cmd_t check_cmd_data,

    // Read address register
    output logic                   ar_valid,
    input  logic                   ar_ready,
    output logic [ AXI_ADDR_W-1:0] ar_addr,
    output logic [BURST_LEN_W-1:0] ar_len,

    // Burst and row issue
    output logic                        burst_load,
    output logic      [BURST_LEN_W-1:0] burst_len_m1,
    input  logic                        tag_space,
    output logic                        row_push,
    output row_desc_t                   row_desc,
    input  logic                        row_space,

    // Buffer slots
    input logic slot_release,

    output logic idle
);

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 4;
  localparam int unsigned PAGE_BEAT_W = 8;
  localparam int unsigned ROWS_W = ROW_W + 1;
  localparam int unsigned CMD_STRIDE_W = STRIDE_W + 2;
  localparam logic [SLOT_W-1:0] ALL_SLOTS = SLOT_W'(DEPTH);

  // Row of a command sequencer
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BYTES_M1_W-1:0]  bytes_m1;
    logic [ROW_BEATS_W-1:0] end_beat;
    stream_e                stream;
    logic [TILE_X_W-1:0]    tx;
    logic [TILE_Y_W-1:0]    ty;
    logic                   last;
  } seq_row_t;

  // Command sources
  logic     [    SOURCES-1:0] source_valid;
  logic     [    SOURCES-1:0] source_ready;
  rd_cmd_t                    source_cmd    [SOURCES];
  seq_row_t                   source_row    [SOURCES];
  logic     [    SOURCES-1:0] row_ready;
  logic     [    SOURCES-1:0] row_take;
  logic                       row_next;
  logic                       pick_check;
  seq_row_t                   next_row;

  // Row being split
  logic                       row_valid;
  logic                       row_first;
  logic     [BEAT_ADDR_W-1:0] row_beat_addr;
  logic     [ROW_BEATS_W-1:0] row_left_m1;
  logic                       page_end;
  logic     [BURST_LEN_W-1:0] cap_m1;
  logic                       last_burst;
  logic                       row_done;
  logic                       ar_free;
  logic     [     SLOT_W-1:0] slots_free;
  logic     [     SLOT_W-1:0] slots_taken;

  assign source_valid[SOURCE_LOADER] = loader_cmd_valid;
  assign source_valid[SOURCE_CHECK] = check_cmd_valid;
  assign source_cmd[SOURCE_LOADER] = loader_cmd_data;
  assign source_cmd[SOURCE_CHECK] = check_cmd_data;
  assign loader_cmd_ready = source_ready[SOURCE_LOADER];
  assign check_cmd_ready = source_ready[SOURCE_CHECK];

  // Sequence the rows of each source
  for (genvar source = 0; source < SOURCES; source++) begin : g_seq
    logic                                  cmd_valid;
    logic                                  cmd_ready;
    rd_cmd_t                               cmd_data;
    logic                                  seq_active;
    logic                                  seq_active_next;
    logic    [             AXI_ADDR_W-1:0] seq_addr;
    logic    [           CMD_STRIDE_W-1:0] seq_stride;
    logic    [             BYTES_M1_W-1:0] seq_bytes_m1;
    logic    [                 ROWS_W-1:0] seq_rows_m1;
    stream_e                               seq_stream;
    logic    [               TILE_X_W-1:0] seq_tx;
    logic    [               TILE_Y_W-1:0] seq_ty;
    logic                                  seq_last_row;
    logic    [            ROW_BEATS_W-1:0] seq_end_beat;
    logic                                  cmd_take;
    logic                                  cmd_usable;
    logic    [             BYTES_M1_W-1:0] cmd_bytes_m1;
    logic                                  row_emit;
    logic    [             CMD_STRIDE_W:0] seq_step;
    logic    [AXI_ADDR_W-CMD_STRIDE_W-1:0] seq_addr_high;

    assign cmd_valid = source_valid[source];
    assign cmd_data = source_cmd[source];
    assign source_ready[source] = cmd_ready;
    assign row_emit = row_take[source];

    assign cmd_take = cmd_valid && cmd_ready;
    assign cmd_usable = cmd_data.rows != '0 && cmd_data.row_bytes != '0;
    assign cmd_bytes_m1 = BYTES_M1_W'(cmd_data.row_bytes - 16'd1);
    assign seq_last_row = seq_rows_m1 == '0;
    assign seq_end_beat = ROW_BEATS_W'((ROW_END_W'(seq_addr[3:0]) + ROW_END_W'(seq_bytes_m1)) >> 4);

    // Step the row address
    // The stride is narrower than the address, so the high part only selects an increment.
    assign seq_step = {1'b0, seq_addr[CMD_STRIDE_W-1:0]} + {1'b0, seq_stride};
    assign seq_addr_high = seq_step[CMD_STRIDE_W] ? seq_addr[AXI_ADDR_W-1:CMD_STRIDE_W] + 1'b1 :
        seq_addr[AXI_ADDR_W-1:CMD_STRIDE_W];

    // Track the active command
    always_comb begin
      seq_active_next = seq_active;
      if (abort) begin
        seq_active_next = 1'b0;
      end else if (row_emit && seq_last_row) begin
        seq_active_next = 1'b0;
      end else if (cmd_take && cmd_usable) begin
        seq_active_next = 1'b1;
      end
    end

    // Accept commands
    // Abort keeps the sequencer inactive, so ready stays high and queued commands are dropped.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seq_active <= 1'b0;
        cmd_ready  <= 1'b0;
      end else begin
        seq_active <= seq_active_next;
        cmd_ready  <= !seq_active_next;
      end
    end

    // Step rows
    always_ff @(posedge clk) begin
      if (cmd_take) begin
        seq_addr     <= cmd_data.base;
        seq_stride   <= cmd_data.stride;
        seq_bytes_m1 <= cmd_bytes_m1;
        seq_rows_m1  <= cmd_data.rows - ROWS_W'(1'b1);
        seq_stream   <= cmd_data.stream;
        seq_tx       <= cmd_data.tx;
        seq_ty       <= cmd_data.ty;
      end else if (row_emit) begin
        seq_addr    <= {seq_addr_high, seq_step[CMD_STRIDE_W-1:0]};
        seq_rows_m1 <= seq_rows_m1 - ROWS_W'(1'b1);
      end
    end

    // Offer the row
    assign row_ready[source] = seq_active;
    assign source_row[source] = '{
            addr: seq_addr,
            bytes_m1: seq_bytes_m1,
            end_beat: seq_end_beat,
            stream: seq_stream,
            tx: seq_tx,
            ty: seq_ty,
            last: seq_last_row
        };
  end

  // Pick the next row
  // A ready check row always goes first. Sources change only between rows, because the
  // realigner takes the beats of one row in a single run. A check command still on its way into
  // its sequencer holds the loader back for that cycle, so one-burst check rows sent back to
  // back do not let loader rows in between.
  assign row_next = !abort && (!row_valid || row_done) &&
      (row_ready[SOURCE_CHECK] || (row_ready[SOURCE_LOADER] && !check_cmd_valid));
  assign pick_check = row_ready[SOURCE_CHECK];
  assign row_take[SOURCE_CHECK] = row_next && pick_check;
  assign row_take[SOURCE_LOADER] = row_next && !pick_check;
  assign next_row = pick_check ? source_row[SOURCE_CHECK] : source_row[SOURCE_LOADER];

  // Size the next burst
  // A burst is cut short only in the last 16 beats of a 4 KB page.
  assign page_end = row_beat_addr[PAGE_BEAT_W-1:BURST_LEN_W] == '1;
  assign cap_m1 = page_end ? ~row_beat_addr[BURST_LEN_W-1:0] : '1;
  assign last_burst = row_left_m1 <= ROW_BEATS_W'(cap_m1);
  assign burst_len_m1 = last_burst ? row_left_m1[BURST_LEN_W-1:0] : cap_m1;
  assign ar_free = !ar_valid || ar_ready;
  assign burst_load = row_valid && !abort && ar_free && tag_space &&
      slots_free > SLOT_W'(burst_len_m1) && (!row_first || row_space);
  assign row_done = burst_load && last_burst;
  assign row_push = burst_load && row_first;

  // Hold the row being split
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      row_first <= 1'b0;
    end else begin
      if (abort) begin
        row_valid <= 1'b0;
      end else if (row_next) begin
        row_valid <= 1'b1;
      end else if (row_done) begin
        row_valid <= 1'b0;
      end
      if (row_next) begin
        row_first <= 1'b1;
      end else if (burst_load) begin
        row_first <= 1'b0;
      end
    end
  end

  // Load row and advance bursts
  always_ff @(posedge clk) begin
    if (row_next) begin
      row_beat_addr <= next_row.addr[AXI_ADDR_W-1:4];
      row_left_m1 <= next_row.end_beat;
      row_desc.check <= pick_check;
      row_desc.stream <= next_row.stream;
      row_desc.tx <= next_row.tx;
      row_desc.ty <= next_row.ty;
      row_desc.offset <= next_row.addr[3:0];
      row_desc.in_beats_m1 <= next_row.end_beat;
      row_desc.extra_beat <= next_row.addr[3:0] != '0 &&
          next_row.end_beat == ROW_BEATS_W'(next_row.bytes_m1[BYTES_M1_W-1:4]);
      row_desc.last_bytes_m1 <= next_row.bytes_m1[3:0];
      row_desc.cmd_last <= next_row.last;
    end else if (burst_load) begin
      if (page_end) begin
        row_beat_addr <= {row_beat_addr[BEAT_ADDR_W-1:PAGE_BEAT_W] + 1'b1, PAGE_BEAT_W'(0)};
      end else begin
        row_beat_addr <= {
          row_beat_addr[BEAT_ADDR_W-1:BURST_LEN_W] + 1'b1, row_beat_addr[BURST_LEN_W-1:0]
        };
      end
      row_left_m1 <= row_left_m1 - ROW_BEATS_W'(burst_len_m1) - ROW_BEATS_W'(1'b1);
    end
  end

  // Present the read address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (burst_load) begin
      ar_valid <= 1'b1;
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      ar_addr <= {row_beat_addr, 4'h0};
      ar_len  <= burst_len_m1;
    end
  end

  // Reserve buffer slots
  assign slots_taken = burst_load ? SLOT_W'(burst_len_m1) + SLOT_W'(1'b1) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_free <= ALL_SLOTS;
    end else begin
      slots_free <= slots_free - slots_taken + SLOT_W'(slot_release);
    end
  end

  assign idle = row_ready == '0 && !row_valid && !ar_valid;

endmodule
