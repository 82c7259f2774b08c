// Prior writer of the L0 record array

module dof_tile_prior_wr
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,
    input logic enable,

    input logic tile_begin,
    input logic tile_left_pad,

    input  logic                  beat_valid,
    output logic                  beat_ready,
    input  logic [1:0][REC_W-9:0] beat_records,
    input  logic [4:0]            beat_nbytes,
    input  logic                  beat_row_last,

    dof_mem_port_if.client rec_wr,

    output logic             loader_done_valid,
    output logic [ROW_W-1:0] loader_done_row,

    output logic done,
    output logic busy
);

  localparam int unsigned WORD_COLS = TILE_W / REC_WORD_PX;
  localparam int unsigned WORD_COL_W = $clog2(WORD_COLS);
  localparam int unsigned BEAT_RECORDS = AXI_DATA_W / REC_W;
  localparam int unsigned LANE_W = $clog2(REC_WORD_PX / BEAT_RECORDS);
  localparam int unsigned PAD_WORDS = HALO / REC_WORD_PX;
  localparam int unsigned ENTRY_W = 1 + REC_ADDR_W + REC_WORD_W;
  localparam logic [WORD_COL_W-1:0] LAST_WORD_COL = WORD_COL_W'(WORD_COLS - 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(REC_WORD_PX / BEAT_RECORDS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_H - 1);
  localparam int unsigned ROWS_W = $clog2(TILE_H + 1);

  typedef enum logic {
    P_DATA,
    P_TRAIL
  } phase_e;

  phase_e phase_q;
  logic [ROW_W-1:0] row_q;
  logic [WORD_COL_W-1:0] word_col_q;
  logic [LANE_W-1:0] lane_q;
  record_t [REC_WORD_PX-1:0] word_q;
  logic [ROWS_W-1:0] rows_done_q;

  record_t first_record;
  record_t second_record;
  record_t last_record;
  logic two_records;
  logic lead;
  logic word_full;
  record_t [REC_WORD_PX-1:0] word_next;
  record_t [REC_WORD_PX-1:0] push_word;

  logic push_valid;
  logic push_ready;
  logic push_row_end;
  logic absorb;
  logic row_end;
  logic [ENTRY_W-1:0] push_entry;
  logic [ENTRY_W-1:0] pop_entry;
  logic pop_valid;
  logic [1:0] queue_count;
  logic pop_row_end;
  logic [REC_ADDR_W-1:0] pop_addr;

  // Convert a prior record to the solver format
  // u and v gain three fractional bits. A record without confidence contributes nothing.
  function automatic record_t to_solver(input logic [REC_W-9:0] raw);
    logic signed [FLOW_W-1:0] u;
    logic signed [FLOW_W-1:0] v;
    record_t result;
    u = raw[FLOW_W-1:0];
    v = raw[2*FLOW_W-1:FLOW_W];
    result = '0;
    if (raw[3*FLOW_W+:CONF_W] != '0) begin
      result.u  = sat16(48'(u) <<< 3);
      result.v  = sat16(48'(v) <<< 3);
      result.xi = raw[3*FLOW_W-1:2*FLOW_W];
    end
    return result;
  endfunction

  assign first_record = to_solver(beat_records[0]);
  assign second_record = to_solver(beat_records[1]);
  assign two_records = beat_nbytes > 5'(REC_W / 8);
  assign last_record = two_records ? second_record : first_record;
  assign lead = tile_left_pad && 32'(word_col_q) < PAD_WORDS;

  // Place the beat's records
  always_comb begin
    word_next = word_q;
    word_next[2*lane_q] = first_record;
    word_next[2*lane_q+1] = two_records ? second_record : first_record;
    word_full = lane_q == LAST_LANE || beat_row_last;
  end

  // Pick the word to push
  // Lanes after the row's last record repeat it, which is the right-edge replication.
  always_comb begin
    push_word = word_next;
    if (phase_q == P_TRAIL) begin
      push_word = {REC_WORD_PX{last_record}};
    end else if (lead) begin
      push_word = {REC_WORD_PX{first_record}};
    end else begin
      for (int lane = 0; lane < REC_WORD_PX; lane++) begin
        if (lane > 2 * lane_q + (two_records ? 1 : 0)) begin
          push_word[lane] = last_record;
        end
      end
    end
  end

  // Decide the cycle's action
  always_comb begin
    push_valid = 1'b0;
    absorb = 1'b0;
    beat_ready = 1'b0;
    row_end = 1'b0;
    if (!abort && enable && beat_valid) begin
      if (phase_q == P_TRAIL || lead) begin
        push_valid = 1'b1;
        row_end = phase_q == P_TRAIL && word_col_q == LAST_WORD_COL && push_ready;
        beat_ready = row_end;
      end else if (!word_full) begin
        absorb = 1'b1;
        beat_ready = 1'b1;
      end else begin
        push_valid = 1'b1;
        row_end = beat_row_last && word_col_q == LAST_WORD_COL && push_ready;
        beat_ready = push_ready && (!beat_row_last || row_end);
      end
    end
  end

  assign push_row_end = word_col_q == LAST_WORD_COL;
  assign push_entry   = {push_row_end, row_q, word_col_q, push_word};

  // Advance through the row
  always_ff @(posedge clk) begin
    if (!rst_n || abort || tile_begin) begin
      phase_q <= P_DATA;
      row_q <= '0;
      word_col_q <= '0;
      lane_q <= '0;
    end else begin
      if (absorb) begin
        lane_q <= lane_q + LANE_W'(1);
      end
      if (push_valid && push_ready) begin
        word_col_q <= word_col_q + WORD_COL_W'(1);
        if (phase_q == P_DATA && !lead) begin
          lane_q <= '0;
          if (beat_row_last && !row_end) begin
            phase_q <= P_TRAIL;
          end
        end
      end
      if (row_end) begin
        phase_q <= P_DATA;
        row_q <= (row_q == LAST_ROW) ? '0 : row_q + ROW_W'(1);
        word_col_q <= '0;
        lane_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (absorb) begin
      word_q <= word_next;
    end
  end

  // Queue words for the record array slot
  dof_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(pop_valid),
      .out_ready(rec_wr.req_ready),
      .out_data (pop_entry),
      .count    (queue_count)
  );

  assign {pop_row_end, pop_addr} = pop_entry[ENTRY_W-1:REC_WORD_W];
  assign rec_wr.req_valid = pop_valid;
  assign rec_wr.req_we = 1'b1;
  assign rec_wr.req_addr = pop_addr;
  assign rec_wr.req_wdata = pop_entry[REC_WORD_W-1:0];

  // Hand each finished row to the solver
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      loader_done_valid <= 1'b0;
      rows_done_q <= '0;
    end else begin
      loader_done_valid <= pop_valid && rec_wr.req_ready && pop_row_end;
      if (tile_begin) begin
        rows_done_q <= '0;
      end else if (pop_valid && rec_wr.req_ready && pop_row_end) begin
        rows_done_q <= rows_done_q + ROWS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid && rec_wr.req_ready && pop_row_end) begin
      loader_done_row <= pop_addr[REC_ADDR_W-1:WORD_COL_W];
    end
  end

  assign done = !enable || (rows_done_q == ROWS_W'(TILE_H) && !loader_done_valid);
  assign busy = pop_valid || loader_done_valid || queue_count != '0;

endmodule
