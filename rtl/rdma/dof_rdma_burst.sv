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

    // Commands
    input  logic    cmd_valid,
    output logic    cmd_ready,
    input  rd_cmd_t cmd_data,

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

  // Command sequencer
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

  // Row being split
  logic                                  row_valid;
  logic                                  row_first;
  logic    [            BEAT_ADDR_W-1:0] row_beat_addr;
  logic    [            ROW_BEATS_W-1:0] row_left_m1;
  logic                                  page_end;
  logic    [            BURST_LEN_W-1:0] cap_m1;
  logic                                  last_burst;
  logic                                  row_done;
  logic                                  ar_free;
  logic    [                 SLOT_W-1:0] slots_free;
  logic    [                 SLOT_W-1:0] slots_taken;

  assign cmd_take = cmd_valid && cmd_ready;
  assign cmd_usable = cmd_data.rows != '0 && cmd_data.row_bytes != '0;
  assign cmd_bytes_m1 = BYTES_M1_W'(cmd_data.row_bytes - 16'd1);
  assign seq_last_row = seq_rows_m1 == '0;
  assign seq_end_beat = ROW_BEATS_W'((ROW_END_W'(seq_addr[3:0]) + ROW_END_W'(seq_bytes_m1)) >> 4);
  assign row_emit = seq_active && !abort && (!row_valid || row_done);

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
      end else if (row_emit) begin
        row_valid <= 1'b1;
      end else if (row_done) begin
        row_valid <= 1'b0;
      end
      if (row_emit) begin
        row_first <= 1'b1;
      end else if (burst_load) begin
        row_first <= 1'b0;
      end
    end
  end

  // Load row and advance bursts
  always_ff @(posedge clk) begin
    if (row_emit) begin
      row_beat_addr <= seq_addr[AXI_ADDR_W-1:4];
      row_left_m1 <= seq_end_beat;
      row_desc.stream <= seq_stream;
      row_desc.tx <= seq_tx;
      row_desc.ty <= seq_ty;
      row_desc.offset <= seq_addr[3:0];
      row_desc.in_beats_m1 <= seq_end_beat;
      row_desc.extra_beat    <= seq_addr[3:0] != '0 &&
          seq_end_beat == ROW_BEATS_W'(seq_bytes_m1[BYTES_M1_W-1:4]);
      row_desc.last_bytes_m1 <= seq_bytes_m1[3:0];
      row_desc.cmd_last <= seq_last_row;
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

  assign idle = !seq_active && !row_valid && !ar_valid;

endmodule
