// Prior sampler of the coarsest flow array

module dof_tile_prior_coarse
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       abort,
    input logic       enable,
    input logic [1:0] shift,

    input logic             tile_begin,
    input logic [COL_W-1:0] col_first,
    input logic [COL_W-1:0] col_last,

    input  logic                  beat_valid,
    output logic                  beat_ready,
    input  logic [1:0][REC_W-9:0] beat_records,
    input  logic [4:0]            beat_nbytes,
    input  logic                  beat_row_last,

    dof_mem_port_if.client prior_wr,

    output logic done,
    output logic busy
);

  localparam int unsigned SPAN_W = COL_W + 1;
  localparam int unsigned LANE_W = $clog2(CFLOW_WORD_PX);
  localparam int unsigned ROWS_W = $clog2(L1_H + 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(CFLOW_WORD_PX - 1);

  logic [ROW_W-1:0] row_q;
  logic [COL_W-1:0] out_col_q;
  logic [SPAN_W-1:0] beat_col_q;
  logic row_full_q;
  logic [ROWS_W-1:0] rows_done_q;
  flow_t [CFLOW_WORD_PX-1:0] word_q;

  logic [COL_W-1:0] last_out_col;
  logic [ROWS_W-1:0] rows;
  logic [SPAN_W-1:0] wanted;
  logic [SPAN_W-1:0] wanted_next;
  logic two_records;
  logic [SPAN_W-1:0] beat_last_col;
  logic hit;
  flow_t sample;
  logic slot_free;
  logic emit;
  logic consume;
  logic row_end;
  logic word_end;
  logic [CFLOW_ADDR_W-1:0] word_addr;

  // Size the coarsest level
  assign last_out_col = COL_W'((TILE_W >> shift) - 1);
  assign rows = ROWS_W'(TILE_H >> shift);

  // Clamp a padded column to the frame
  function automatic logic [SPAN_W-1:0] clamp(
      input logic [SPAN_W-1:0] column, input logic [COL_W-1:0] first, input logic [COL_W-1:0] last);
    if (column < SPAN_W'(first)) begin
      return SPAN_W'(first);
    end
    if (column > SPAN_W'(last)) begin
      return SPAN_W'(last);
    end
    return column;
  endfunction

  // Convert a prior record to the coarsest level
  // u and v gain three fractional bits and lose one per level. A record without confidence
  // contributes nothing.
  function automatic flow_t to_coarse(input logic [REC_W-9:0] raw, input logic [1:0] level);
    logic signed [FLOW_W-1:0] u;
    logic signed [FLOW_W-1:0] v;
    flow_t result;
    u = raw[FLOW_W-1:0];
    v = raw[2*FLOW_W-1:FLOW_W];
    result = '0;
    if (raw[3*FLOW_W+:CONF_W] != '0) begin
      result.u = sat16((48'(u) <<< 3) >>> level);
      result.v = sat16((48'(v) <<< 3) >>> level);
      result.x = raw[3*FLOW_W-1:2*FLOW_W];
    end
    return result;
  endfunction

  // Find the wanted record in the beat
  assign wanted = clamp(SPAN_W'(out_col_q) << shift, col_first, col_last);
  assign wanted_next = clamp((SPAN_W'(out_col_q) + SPAN_W'(1)) << shift, col_first, col_last);
  assign two_records = beat_nbytes > 5'(REC_W / 8);
  assign beat_last_col = beat_col_q + (two_records ? SPAN_W'(1) : '0);
  assign hit = wanted == beat_col_q || (two_records && wanted == beat_last_col);
  assign sample = to_coarse(beat_records[wanted!=beat_col_q], shift);

  // Decide the cycle's action
  // A beat leaves once it holds no further wanted record; after the row's last output the rest of
  // the row is dropped.
  assign slot_free = !prior_wr.req_valid || prior_wr.req_ready;
  assign word_end = out_col_q[LANE_W-1:0] == LAST_LANE;

  always_comb begin
    emit = 1'b0;
    consume = 1'b0;
    if (!abort && enable && beat_valid) begin
      if (row_full_q) begin
        consume = 1'b1;
      end else if (hit) begin
        emit = slot_free;
        consume = slot_free && (out_col_q == last_out_col || wanted_next > beat_last_col);
      end else begin
        consume = 1'b1;
      end
    end
  end

  assign beat_ready = consume;
  assign row_end = consume && beat_row_last;

  // Walk the outputs of each row
  always_ff @(posedge clk) begin
    if (!rst_n || abort || tile_begin) begin
      row_q <= '0;
      out_col_q <= '0;
      beat_col_q <= SPAN_W'(col_first);
      row_full_q <= 1'b0;
      rows_done_q <= '0;
    end else begin
      if (emit) begin
        out_col_q <= out_col_q + COL_W'(1);
        if (out_col_q == last_out_col) begin
          row_full_q <= 1'b1;
        end
      end
      if (consume) begin
        beat_col_q <= beat_col_q + SPAN_W'(2);
      end
      if (row_end) begin
        row_q <= row_q + ROW_W'(1);
        out_col_q <= '0;
        beat_col_q <= SPAN_W'(col_first);
        row_full_q <= 1'b0;
        rows_done_q <= rows_done_q + ROWS_W'(1);
      end
    end
  end

  // Gather four pixels a word
  always_ff @(posedge clk) begin
    if (emit) begin
      word_q[out_col_q[LANE_W-1:0]] <= sample;
    end
  end

  always_comb begin
    if (shift == 2'd1) begin
      word_addr = CFLOW_ADDR_W'({row_q, out_col_q[COL_W-2:LANE_W]});
    end else begin
      word_addr = CFLOW_ADDR_W'(CFLOW_L2_BASE) + CFLOW_ADDR_W'({row_q, out_col_q[COL_W-3:LANE_W]});
    end
  end

  // Write whole words
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      prior_wr.req_valid <= 1'b0;
    end else if (slot_free) begin
      prior_wr.req_valid <= emit && word_end;
    end
  end

  always_ff @(posedge clk) begin
    if (emit && word_end) begin
      prior_wr.req_addr <= word_addr;
    end
  end

  assign prior_wr.req_wdata = word_q;
  assign prior_wr.req_we = 1'b1;

  assign done = !enable || (rows_done_q == rows && !prior_wr.req_valid);
  assign busy = prior_wr.req_valid;

endmodule
