// Warp path: row window, compensation and t-row delay

module dof_warp_path
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Pass start of a warp pass and its geometry
    input logic             start,
    input logic [      1:0] level,
    input logic [ROW_W-1:0] row_first,
    input logic [ROW_W-1:0] row_last,
    input logic [COL_W-1:0] col_first,
    input logic [COL_W-1:0] col_last,

    input  logic        word_valid,
    output logic        word_ready,
    input  frame_word_t word_data,

    input  logic       prop_valid,
    output logic       prop_ready,
    input  flow_beat_t prop_data,

    output logic        beat_valid,
    input  logic        beat_ready,
    output frame_beat_t beat_data,

    output logic busy
);

  localparam int unsigned FRAMES = 3;
  localparam int unsigned REACH_W = $clog2(WARP_REACH + 1);
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned WINDOW_SLOTS = 2 * WARP_REACH + 2;
  localparam int unsigned DELAY_SLOTS = WINDOW_SLOTS / 2 + 1;
  localparam int unsigned DELAY_SLOT_W = $clog2(DELAY_SLOTS);
  localparam int unsigned WORD_COLS = TILE_W / FRAME_WORD_PX;
  localparam int unsigned WORD_COL_W = $clog2(WORD_COLS);
  localparam int unsigned WINDOW_ADDR_W = SLOT_W - 1 + WORD_COL_W;
  localparam int unsigned ENTRY_PX = FRAME_WORD_PX / 2;
  localparam int unsigned TAP_W = SAMPLE_W + 1;
  localparam int unsigned ENTRY_W = ENTRY_PX * TAP_W;
  localparam int unsigned DELAY_PX_W = SAMPLE_W + FRAMES;
  localparam int unsigned DELAY_W = FRAME_WORD_PX * DELAY_PX_W;
  localparam int unsigned DELAY_DEPTH = DELAY_SLOTS * WORD_COLS;
  localparam int unsigned DELAY_ADDR_W = DELAY_SLOT_W + WORD_COL_W;
  localparam int unsigned PAIR_W = COL_W - 1;
  localparam int unsigned LATENCY = 9;
  localparam int unsigned DELAY_STAGE = 4;
  localparam int unsigned READ_STAGE = 2;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(LATENCY + 1) + 1;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(WINDOW_SLOTS - 1);
  localparam logic [DELAY_SLOT_W-1:0] LAST_DELAY_SLOT = DELAY_SLOT_W'(DELAY_SLOTS - 1);
  // A row may be written once every output row that needs the row it replaces has been read.
  localparam logic [ROW_W:0] WRITE_LEAD = (ROW_W + 1)'(WINDOW_SLOTS / 2);

  // Beat moving through the compensation pipeline
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [SLOT_W-1:0] slot;
    logic [DELAY_SLOT_W-1:0] delay_slot;
    logic eol;
    logic eop;
    flow_t [LANES-1:0] flow;
    logic [LANES-1:0][DELAY_PX_W-1:0] delayed;
  } stage_t;

  // Latch the pass geometry
  logic [REACH_W-1:0] reach_q;
  logic [ROW_W-1:0] last_row_q;
  logic [COL_W-1:0] last_col_q;
  logic [PAIR_W-1:0] last_pair_q;
  logic [ROW_W:0] rows_q;
  logic [ROW_W-1:0] row_first_q;
  logic [ROW_W-1:0] row_last_q;
  logic [COL_W-1:0] col_first_q;
  logic [COL_W-1:0] col_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach_q <= '0;
      last_row_q <= '0;
      last_col_q <= '0;
      last_pair_q <= '0;
      rows_q <= '0;
      row_first_q <= '0;
      row_last_q <= '0;
      col_first_q <= '0;
      col_last_q <= '0;
    end else if (start) begin
      reach_q <= REACH_W'(WARP_REACH >> level);
      last_row_q <= ROW_W'((TILE_H >> level) - 1);
      last_col_q <= COL_W'((TILE_W >> level) - 1);
      last_pair_q <= PAIR_W'((TILE_W >> level) / LANES - 1);
      rows_q <= (ROW_W + 1)'(TILE_H >> level);
      row_first_q <= row_first;
      row_last_q <= row_last;
      col_first_q <= col_first;
      col_last_q <= col_last;
    end
  end

  // Write the incoming rows
  logic writing_q;
  logic [ROW_W:0] write_row_q;
  logic [SLOT_W-1:0] write_slot_q;
  logic [DELAY_SLOT_W-1:0] write_delay_slot_q;
  logic [ROW_W:0] rows_read_q;
  logic [ROW_W:0] rows_written_q;
  logic word_take;

  assign word_ready = rst_n && (abort || writing_q && write_row_q <= rows_read_q + WRITE_LEAD);
  assign word_take  = word_valid && word_ready && !abort;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      writing_q <= 1'b0;
      write_row_q <= '0;
      write_slot_q <= '0;
      write_delay_slot_q <= '0;
    end else if (start) begin
      writing_q <= 1'b1;
      write_row_q <= '0;
      write_slot_q <= '0;
      write_delay_slot_q <= '0;
    end else if (word_take && word_data.eol) begin
      writing_q <= !word_data.eop;
      write_row_q <= write_row_q + (ROW_W + 1)'(1);
      write_slot_q <= (write_slot_q == LAST_SLOT) ? '0 : write_slot_q + SLOT_W'(1);
      write_delay_slot_q <= (write_delay_slot_q == LAST_DELAY_SLOT) ? '0 :
          write_delay_slot_q + DELAY_SLOT_W'(1);
    end
  end

  // Register the window and delay writes
  logic write_valid_q;
  logic write_eol_q;
  logic write_parity_q;
  logic [WINDOW_ADDR_W-1:0] write_addr_q;
  logic [DELAY_ADDR_W-1:0] write_delay_addr_q;
  logic [1:0][1:0][ENTRY_W-1:0] write_entry_q;
  logic [DELAY_W-1:0] write_delay_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      write_valid_q <= 1'b0;
      write_eol_q   <= 1'b0;
    end else begin
      write_valid_q <= word_take;
      write_eol_q   <= word_take && word_data.eol;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take) begin
      write_parity_q <= write_slot_q[0];
      write_addr_q <= {write_slot_q[SLOT_W-1:1], word_data.col[COL_W-1:3]};
      write_delay_addr_q <= {write_delay_slot_q, word_data.col[COL_W-1:3]};
      for (int frame = 0; frame < 2; frame++) begin
        for (int column_parity = 0; column_parity < 2; column_parity++) begin
          for (int pixel = 0; pixel < ENTRY_PX; pixel++) begin
            write_entry_q[frame][column_parity][TAP_W*pixel+:TAP_W] <= {
              word_data.bad[2*frame][2*pixel+column_parity],
              word_data.sample[2*frame][2*pixel+column_parity]
            };
          end
        end
      end
      for (int pixel = 0; pixel < FRAME_WORD_PX; pixel++) begin
        write_delay_q[DELAY_PX_W*pixel+:DELAY_PX_W] <= {
          word_data.bad[2][pixel],
          word_data.bad[1][pixel],
          word_data.bad[0][pixel],
          word_data.sample[1][pixel]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      rows_written_q <= '0;
    end else if (write_eol_q) begin
      rows_written_q <= rows_written_q + (ROW_W + 1)'(1);
    end
  end

  // Issue beats once their rows are in the window
  logic issuing_q;
  logic [ROW_W-1:0] issue_row_q;
  logic [PAIR_W-1:0] issue_pair_q;
  logic [SLOT_W-1:0] issue_slot_q;
  logic [DELAY_SLOT_W-1:0] issue_delay_slot_q;
  logic [ROW_W:0] rows_needed_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic rows_ok;
  logic credit_ok;
  logic issue;
  logic issue_eol;
  logic push;

  assign rows_ok = rows_written_q >= rows_needed_q;
  assign credit_ok = 32'(inflight_q) + 32'(fifo_count) < FIFO_DEPTH;
  assign prop_ready = rst_n && (abort || issuing_q && rows_ok && credit_ok);
  assign issue = prop_valid && prop_ready && !abort;
  assign issue_eol = issue_pair_q == last_pair_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      issuing_q <= 1'b0;
      issue_row_q <= '0;
      issue_pair_q <= '0;
      issue_slot_q <= '0;
      issue_delay_slot_q <= '0;
      rows_needed_q <= '0;
    end else if (start) begin
      issuing_q <= 1'b1;
      issue_row_q <= '0;
      issue_pair_q <= '0;
      issue_slot_q <= '0;
      issue_delay_slot_q <= '0;
      rows_needed_q <= (ROW_W + 1)'((WARP_REACH >> level) + 1);
    end else if (issue) begin
      issue_pair_q <= issue_pair_q + PAIR_W'(1);
      if (issue_eol) begin
        issue_pair_q <= '0;
        issue_row_q <= issue_row_q + ROW_W'(1);
        issue_slot_q <= (issue_slot_q == LAST_SLOT) ? '0 : issue_slot_q + SLOT_W'(1);
        issue_delay_slot_q <= (issue_delay_slot_q == LAST_DELAY_SLOT) ? '0 :
            issue_delay_slot_q + DELAY_SLOT_W'(1);
        if (rows_needed_q != rows_q) begin
          rows_needed_q <= rows_needed_q + (ROW_W + 1)'(1);
        end
        if (issue_row_q == last_row_q) begin
          issuing_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(issue) - INFLIGHT_W'(push);
    end
  end

  // Carry each beat through the pipeline
  stage_t stage_q[LATENCY];
  stage_t issued;
  logic [DELAY_W-1:0] delay_data;
  logic [DELAY_ADDR_W-1:0] delay_read_addr_q;

  always_comb begin
    issued = '0;
    issued.valid = issue;
    issued.row = issue_row_q;
    issued.col = {issue_pair_q, 1'b0};
    issued.slot = issue_slot_q;
    issued.delay_slot = issue_delay_slot_q;
    issued.eol = issue_eol;
    issued.eop = issue_eol && issue_row_q == last_row_q;
    issued.flow = prop_data.f;
  end

  always_ff @(posedge clk) begin
    stage_q[0] <= issued;
    for (int stage = 1; stage < LATENCY; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      stage_q[DELAY_STAGE].delayed[lane] <= delay_data[DELAY_PX_W*(
          32'(stage_q[DELAY_STAGE-1].col[2:0])+lane)+:DELAY_PX_W];
    end
    if (!rst_n || abort) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        stage_q[stage].valid <= 1'b0;
      end
    end
  end

  // Count the rows whose reads are done
  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      rows_read_q <= '0;
    end else if (stage_q[READ_STAGE].valid && stage_q[READ_STAGE].eol) begin
      rows_read_q <= rows_read_q + (ROW_W + 1)'(1);
    end
  end

  // Delay t and the own flags to the output row
  always_ff @(posedge clk) begin
    delay_read_addr_q <= {stage_q[READ_STAGE-1].delay_slot, stage_q[READ_STAGE-1].col[COL_W-1:3]};
  end

  dof_rf_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_delay (
      .clk  (clk),
      .we   (write_valid_q),
      .waddr(write_delay_addr_q),
      .wdata(write_delay_q),
      .re   (stage_q[READ_STAGE].valid),
      .raddr(delay_read_addr_q),
      .rdata(delay_data)
  );

  // Compensate t-1 and t+1 in each lane
  logic [LANES-1:0][1:0][SAMPLE_W-1:0] value;
  logic [LANES-1:0][1:0] invalid;
  logic [LANES-1:0][1:0] outside;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar frame = 0; frame < 2; frame++) begin : g_frame
      dof_warp_sample #(
          .NEGATE(frame == 0)
      ) u_sample (
          .clk         (clk),
          .rst_n       (rst_n),
          .reach       (reach_q),
          .last_row    (last_row_q),
          .last_col    (last_col_q),
          .row_first   (row_first_q),
          .row_last    (row_last_q),
          .col_first   (col_first_q),
          .col_last    (col_last_q),
          .row         (stage_q[0].row),
          .col         (stage_q[0].col | COL_W'(lane)),
          .row_slot    (stage_q[0].slot),
          .flow_u      (stage_q[0].flow[lane].u),
          .flow_v      (stage_q[0].flow[lane].v),
          .read_en     (stage_q[0].valid),
          .write_en    (write_valid_q),
          .write_parity(write_parity_q),
          .write_addr  (write_addr_q),
          .write_entry (write_entry_q[frame]),
          .value       (value[lane][frame]),
          .invalid     (invalid[lane][frame]),
          .outside     (outside[lane][frame])
      );
    end
  end

  // Form the output beat
  stage_t last;
  frame_beat_t beat;

  assign last = stage_q[LATENCY-1];
  assign push = last.valid;

  logic unused_stage;
  assign unused_stage = ^{last.slot, last.delay_slot};

  always_comb begin
    beat = '0;
    beat.row = last.row;
    beat.col = last.col;
    beat.eol = last.eol;
    beat.eop = last.eop;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.prev[lane] = value[lane][0];
      beat.next[lane] = value[lane][1];
      beat.cur[lane] = last.delayed[lane][SAMPLE_W-1:0];
      beat.raw_bad[lane] = last.delayed[lane][DELAY_PX_W-1:SAMPLE_W];
      beat.bad[lane] = {invalid[lane][1], last.delayed[lane][SAMPLE_W+1], invalid[lane][0]};
      beat.warp_invalid[lane] = outside[lane];
      beat.up[lane] = last.flow[lane].u;
      beat.vp[lane] = last.flow[lane].v;
      beat.xp[lane] = last.flow[lane].x;
    end
  end

  // Buffer the output
  logic fifo_in_ready;
  logic fifo_out_valid;

  dof_fifo #(
      .WIDTH($bits(frame_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (beat),
      .out_valid(fifo_out_valid),
      .out_ready(beat_ready || abort),
      .out_data (beat_data),
      .count    (fifo_count)
  );

  assign beat_valid = fifo_out_valid && !abort;

  assign busy = writing_q || write_valid_q || issuing_q || inflight_q != '0 || fifo_out_valid;

`ifndef SYNTHESIS
  // Credit keeps the output buffer from overflowing
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_in_ready);
  // Incoming words follow the write raster
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      word_take |-> {1'b0, word_data.row} == write_row_q);
  // Propagation flow follows the issue raster
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      issue |-> prop_data.row == issue_row_q && prop_data.col == {issue_pair_q, 1'b0} &&
      prop_data.eol == issued.eol && prop_data.eop == issued.eop);
`endif

endmodule
