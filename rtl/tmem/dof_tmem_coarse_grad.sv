// Gradient array and stored-pass reader

module dof_tmem_coarse_grad
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic  [                     1:0] sink_level,
    input logic                             sink_valid,
    input logic  [               ROW_W-1:0] sink_row,
    input logic  [$clog2(L1_W / LANES)-1:0] sink_pair,
    input grad_t [               LANES-1:0] sink_data,

    input logic       start,
    input logic [1:0] level,

    dof_stream_if.src stored,

    output logic busy
);

  // One word holds the two pixels of a beat. L1 rows take 64 words and L2 rows 32, both from
  // address 0.
  localparam int unsigned WORDS = L1_PIXELS / LANES;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_W = LANES * $bits(grad_t);
  localparam int unsigned L1_PAIR_BITS = $clog2(L1_W / LANES);
  localparam int unsigned PAIR_W = L1_PAIR_BITS;
  localparam int unsigned L2_PAIR_BITS = $clog2(L2_W / LANES);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned BEAT_W = $bits(grad_beat_t);

  // Carry the beat position beside the array read
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [PAIR_W-1:0] pair;
    logic eol;
    logic eop;
  } position_t;

  function automatic logic [ADDR_W-1:0] word_address(
      input logic [1:0] word_level, input logic [ROW_W-1:0] row, input logic [PAIR_W-1:0] pair);
    if (word_level == 2'd1) begin
      return ADDR_W'({row, pair});
    end
    return ADDR_W'({row, pair[L2_PAIR_BITS-1:0]});
  endfunction

  // Walk the level in raster order
  logic active;
  logic [1:0] read_level;
  logic [ROW_W-1:0] read_row;
  logic [PAIR_W-1:0] read_pair;
  logic [ROW_W-1:0] last_row;
  logic [PAIR_W-1:0] last_pair;
  logic row_end;
  logic pass_end;
  logic issue;
  logic room;

  logic access_valid_q;
  logic access_we_q;
  logic access_read_q;
  logic [ADDR_W-1:0] access_addr_q;
  logic [WORD_W-1:0] access_wdata_q;
  position_t access_position_q;

  logic read_done;
  position_t read_position_q;
  logic [WORD_W-1:0] read_data;

  logic fifo_ready;
  logic [BEAT_W-1:0] fifo_data;
  logic [SLOT_COUNT_W-1:0] fifo_count;
  grad_beat_t read_beat;

  assign row_end = read_pair == last_pair;
  assign pass_end = row_end && read_row == last_row;

  // Keep a slot for every read in flight
  assign room = 32'(fifo_count) + 32'(access_read_q) + 32'(read_done) < SLOTS;
  assign issue = active && room && !sink_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      read_level <= '0;
      read_row <= '0;
      read_pair <= '0;
      last_row <= '0;
      last_pair <= '0;
    end else if (abort) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
      read_level <= level;
      read_row <= '0;
      read_pair <= '0;
      last_row <= ROW_W'((TILE_H >> level) - 1);
      last_pair <= PAIR_W'((TILE_W >> level) / LANES - 1);
    end else if (issue) begin
      if (row_end) begin
        read_pair <= '0;
        read_row  <= read_row + ROW_W'(1);
      end else begin
        read_pair <= read_pair + PAIR_W'(1);
      end
      if (pass_end) begin
        active <= 1'b0;
      end
    end
  end

  // Register the access
  // Stage 7 writes only on the first pass of a level and this reader runs only on stored passes,
  // so the two never meet. The write still wins, so a misuse cannot drop it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
      access_we_q <= 1'b0;
      access_read_q <= 1'b0;
    end else begin
      access_valid_q <= sink_valid || issue;
      access_we_q <= sink_valid;
      access_read_q <= issue && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (sink_valid) begin
      access_addr_q  <= word_address(sink_level, sink_row, sink_pair);
      access_wdata_q <= sink_data;
    end else if (issue) begin
      access_addr_q <= word_address(read_level, read_row, read_pair);
      access_position_q <= '{row: read_row, pair: read_pair, eol: row_end, eop: pass_end};
    end
  end

  dof_sp_ram #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (access_valid_q),
      .we   (access_we_q),
      .addr (access_addr_q),
      .wdata(access_wdata_q),
      .rdata(read_data)
  );

  // Queue the gradient beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= access_read_q && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (access_read_q) begin
      read_position_q <= access_position_q;
    end
  end

  assign read_beat = '{
          row: read_position_q.row,
          col: COL_W'({read_position_q.pair, 1'b0}),
          g: read_data,
          prop: '0,
          eol: read_position_q.eol,
          eop: read_position_q.eop
      };

  dof_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SLOTS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .in_valid (read_done),
      .in_ready (fifo_ready),
      .in_data  (read_beat),
      .out_valid(stored.valid),
      .out_ready(stored.ready),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  assign stored.data = grad_beat_t'(fifo_data);

  assign busy = active || access_valid_q || read_done || fifo_count != '0;

`ifndef SYNTHESIS
  // Check the slot reservation
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> fifo_ready)
  else $error("dof_tmem_coarse_grad: gradient word read with no free slot");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> level == 2'd1 || level == 2'd2)
  else $error("dof_tmem_coarse_grad: stored pass on level %0d", level);
`endif

endmodule
