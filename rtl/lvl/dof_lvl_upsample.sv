// Propagation flow upsampler

module dof_lvl_upsample
  import dof_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       abort,
    input logic       start,
    input logic [1:0] level,

    output logic                                   req_valid,
    input  logic                                   req_ready,
    output logic [               CFLOW_ADDR_W-1:0] req_addr,
    input  logic                                   rsp_valid,
    input  logic [CFLOW_WORD_PX*$bits(flow_t)-1:0] rsp_rdata,

           dof_stream_if.src prop,
    output logic             idle
);

  localparam int unsigned WORD_W = CFLOW_WORD_PX * $bits(flow_t);
  localparam int unsigned ROW_WORDS = L1_W / CFLOW_WORD_PX;
  localparam int unsigned INDEX_W = $clog2(ROW_WORDS);
  localparam int unsigned LANE_W = $clog2(CFLOW_WORD_PX);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned BUFFER_DEPTH = SLOTS * ROW_WORDS;
  localparam int unsigned SUM_DEPTH = 4;
  localparam int unsigned SUM_COUNT_W = $clog2(SUM_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned COLUMN_W = FLOW_W + 1;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(CFLOW_WORD_PX - 1);

  // Sum of two vertically adjacent coarse pixels
  typedef struct packed {
    logic signed [COLUMN_W-1:0] x;
    logic signed [COLUMN_W-1:0] v;
    logic signed [COLUMN_W-1:0] u;
  } column_t;

  // Word position in the fine row
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [INDEX_W-1:0] word;
    logic last_word;
    logic last_row;
  } position_t;

  // Column sums of one word position
  typedef struct packed {
    position_t position;
    column_t [CFLOW_WORD_PX-1:0] column;
  } sum_entry_t;

  localparam int unsigned ENTRY_W = $bits(sum_entry_t);

  // Pass geometry
  logic [INDEX_W-1:0] last_word;
  logic [ROW_W-1:0] last_coarse_row;
  logic [ROW_W-1:0] last_fine_row;

  // Fill side
  logic filling;
  logic [ROW_W-1:0] fill_row;
  logic [CFLOW_ADDR_W-1:0] first_addr;
  logic request_valid;
  logic [CFLOW_ADDR_W-1:0] request_addr;
  logic request_load;
  logic request_accept;
  logic request_drop;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [ROW_W:0] retired;
  logic slot_free;
  logic unused_request;

  // Buffer write side
  logic write_slot;
  logic [INDEX_W-1:0] write_word;
  logic [ROW_W-1:0] filled;

  // Buffer read side
  logic issuing;
  logic [ROW_W-1:0] issue_row;
  logic [INDEX_W-1:0] issue_word;
  logic issue_lower;
  logic [ROW_W-1:0] upper_row;
  logic [ROW_W-1:0] lower_row;
  logic issue_go;
  logic issue_retire;
  logic [SUM_COUNT_W-1:0] reserved;
  logic buffer_read;
  logic [$clog2(BUFFER_DEPTH)-1:0] buffer_raddr;
  logic [WORD_W-1:0] buffer_rdata;

  // Column sum pipeline
  logic upper_arrives;
  logic lower_arrives;
  logic sum_ready;
  flow_t [CFLOW_WORD_PX-1:0] upper_word;
  flow_t [CFLOW_WORD_PX-1:0] lower_word;
  flow_t [CFLOW_WORD_PX-1:0] buffer_flow;
  position_t lower_position;
  position_t sum_position;
  sum_entry_t sum_in;
  logic sum_in_ready;
  logic sum_valid;
  logic sum_pop;
  logic [ENTRY_W-1:0] sum_head_bits;
  sum_entry_t sum_head;
  logic [SUM_COUNT_W-1:0] sum_count;

  // Beat former
  logic current_valid;
  sum_entry_t current;
  logic [LANE_W-1:0] current_lane;
  logic need_next;
  logic current_free;
  logic beat_go;
  column_t left_column;
  column_t right_column;
  logic prop_valid;
  flow_beat_t prop_data;

  // Round, double and saturate one pixel
  // rnd(2*S, 2) equals (S + 1) >> 1, so the doubling needs no adder of its own.
  function automatic flow_t propagate(input column_t left, input column_t right);
    logic signed [COLUMN_W:0] flow_u;
    logic signed [COLUMN_W:0] flow_v;
    logic signed [COLUMN_W:0] flow_x;
    flow_t result;
    flow_u   = (COLUMN_W + 1)'(left.u) + (COLUMN_W + 1)'(right.u) + (COLUMN_W + 1)'(1);
    flow_v   = (COLUMN_W + 1)'(left.v) + (COLUMN_W + 1)'(right.v) + (COLUMN_W + 1)'(1);
    flow_x   = (COLUMN_W + 1)'(left.x) + (COLUMN_W + 1)'(right.x) + (COLUMN_W + 1)'(2);
    result.u = saturate(COLUMN_W'(flow_u >>> 1));
    result.v = saturate(COLUMN_W'(flow_v >>> 1));
    result.x = FLOW_W'(flow_x >>> 2);
    return result;
  endfunction

  function automatic logic signed [FLOW_W-1:0] saturate(input logic signed [COLUMN_W-1:0] value);
    if (value[COLUMN_W-1] != value[COLUMN_W-2]) begin
      return value[COLUMN_W-1] ? {1'b1, {(FLOW_W - 1) {1'b0}}} : {1'b0, {(FLOW_W - 1) {1'b1}}};
    end
    return value[FLOW_W-1:0];
  endfunction

  // Fetch coarse rows into the free slot
  // Row f goes into the slot of row f-2, which is free once row f-2 has been retired.
  assign slot_free  = {1'b0, fill_row} < retired + (ROW_W + 1)'(SLOTS);
  assign first_addr = (level == 2'd0) ? '0 : CFLOW_ADDR_W'(CFLOW_L2_BASE);

  dof_lvl_raster_walk #(
      .ADDR_W(CFLOW_ADDR_W),
      .WORD_W(INDEX_W)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (start),
      .enable    (1'b1),
      .first_addr(first_addr),
      .last_word (last_word),
      .last_row  (last_coarse_row),
      .space     (slot_free),
      .active    (filling),
      .row       (fill_row),
      .req_valid (request_valid),
      .req_ready (req_ready),
      .req_addr  (request_addr),
      .req_load  (request_load),
      .req_accept(request_accept),
      .req_drop  (request_drop)
  );

  // Ignore the request counts
  // Slots are freed by retired rows here, so loaded and dropped requests are not counted.
  assign unused_request = request_load ^ request_drop;

  // Pick the coarse rows of the fine row
  assign upper_row = issue_row >> 1;
  assign lower_row = (issue_row[0] && upper_row != last_coarse_row) ? upper_row + ROW_W'(1) :
      upper_row;
  assign issue_go = issuing && !abort &&
      (issue_lower || (lower_row < filled && reserved < SUM_COUNT_W'(SUM_DEPTH)));
  assign issue_retire = issue_go && issue_lower && issue_row[0] && issue_word == last_word;
  assign buffer_read = issue_go;
  assign buffer_raddr = {issue_lower ? lower_row[0] : upper_row[0], issue_word};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_word <= '0;
      last_coarse_row <= '0;
      last_fine_row <= '0;
      outstanding <= '0;
      retired <= '0;
      write_slot <= 1'b0;
      write_word <= '0;
      filled <= '0;
      issuing <= 1'b0;
      issue_row <= '0;
      issue_word <= '0;
      issue_lower <= 1'b0;
      reserved <= '0;
    end else begin
      if (start) begin
        last_word <= INDEX_W'((ROW_WORDS >> level) - 1);
        last_coarse_row <= ROW_W'((L1_H >> level) - 1);
        last_fine_row <= ROW_W'((TILE_H >> level) - 1);
        retired <= '0;
        write_slot <= 1'b0;
        write_word <= '0;
        filled <= '0;
        issuing <= 1'b1;
        issue_row <= '0;
        issue_word <= '0;
        issue_lower <= 1'b0;
      end

      // Count the reads in flight
      outstanding <= outstanding + OUTSTANDING_W'(request_accept) - OUTSTANDING_W'(rsp_valid);

      // Place each answer in its slot
      if (rsp_valid) begin
        if (write_word == last_word) begin
          write_word <= '0;
          write_slot <= !write_slot;
          filled <= filled + ROW_W'(1);
        end else begin
          write_word <= write_word + INDEX_W'(1);
        end
      end

      // Read the upper then the lower row of each word position
      if (issue_go) begin
        issue_lower <= !issue_lower;
        if (issue_lower) begin
          if (issue_word == last_word) begin
            issue_word <= '0;
            issue_row  <= issue_row + ROW_W'(1);
            if (issue_row == last_fine_row) begin
              issuing <= 1'b0;
            end
          end else begin
            issue_word <= issue_word + INDEX_W'(1);
          end
        end
      end
      if (issue_retire) begin
        retired <= retired + (ROW_W + 1)'(1);
      end
      reserved <= reserved + SUM_COUNT_W'(issue_go && !issue_lower) - SUM_COUNT_W'(sum_pop);

      // Drop the pass on abort
      // Reads already accepted are still answered and written, so only the counters stop.
      if (abort) begin
        issuing  <= 1'b0;
        reserved <= '0;
      end
    end
  end

  // Hold two coarse rows
  dof_rf_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(WORD_W)
  ) u_rows (
      .clk  (clk),
      .we   (rsp_valid),
      .waddr({write_slot, write_word}),
      .wdata(rsp_rdata),
      .re   (buffer_read),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata)
  );

  // Add the two rows of each column
  assign buffer_flow = buffer_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_arrives <= 1'b0;
      lower_arrives <= 1'b0;
      sum_ready <= 1'b0;
      upper_word <= '0;
      lower_word <= '0;
      lower_position <= '0;
      sum_position <= '0;
    end else begin
      upper_arrives <= issue_go && !issue_lower;
      lower_arrives <= issue_go && issue_lower;
      sum_ready <= lower_arrives && !abort;
      if (issue_go && issue_lower) begin
        lower_position.row <= issue_row;
        lower_position.word <= issue_word;
        lower_position.last_word <= issue_word == last_word;
        lower_position.last_row <= issue_row == last_fine_row;
      end
      if (upper_arrives) begin
        upper_word <= buffer_flow;
      end
      if (lower_arrives) begin
        lower_word   <= buffer_flow;
        sum_position <= lower_position;
      end
      if (abort) begin
        upper_arrives <= 1'b0;
        lower_arrives <= 1'b0;
        sum_ready <= 1'b0;
      end
    end
  end

  always_comb begin
    sum_in.position = sum_position;
    for (int pixel = 0; pixel < int'(CFLOW_WORD_PX); pixel++) begin
      sum_in.column[pixel].u = COLUMN_W'(upper_word[pixel].u) + COLUMN_W'(lower_word[pixel].u);
      sum_in.column[pixel].v = COLUMN_W'(upper_word[pixel].v) + COLUMN_W'(lower_word[pixel].v);
      sum_in.column[pixel].x = COLUMN_W'(upper_word[pixel].x) + COLUMN_W'(lower_word[pixel].x);
    end
  end

  dof_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(SUM_DEPTH)
  ) u_sums (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .in_valid (sum_ready),
      .in_ready (sum_in_ready),
      .in_data  (sum_in),
      .out_valid(sum_valid),
      .out_ready(sum_pop),
      .out_data (sum_head_bits),
      .count    (sum_count)
  );

  assign sum_head = sum_entry_t'(sum_head_bits);

  // Form two fine pixels a beat
  // The right pixel of the last beat of a word needs the first column of the next word, except
  // at the end of the row, where the column index is clamped.
  assign need_next = current_lane == LAST_LANE && !current.position.last_word;
  assign beat_go = current_valid && (!need_next || sum_valid) && (!prop_valid || prop.ready) &&
      !abort;
  assign current_free = !current_valid || (beat_go && current_lane == LAST_LANE);
  assign sum_pop = current_free && sum_valid && !abort;
  assign left_column = current.column[current_lane];

  always_comb begin
    if (current_lane != LAST_LANE) begin
      right_column = current.column[current_lane+LANE_W'(1)];
    end else if (current.position.last_word) begin
      right_column = current.column[LAST_LANE];
    end else begin
      right_column = sum_head.column[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current <= '0;
      current_lane <= '0;
      prop_valid <= 1'b0;
      prop_data <= '0;
    end else begin
      if (prop.ready) begin
        prop_valid <= 1'b0;
      end
      if (beat_go) begin
        prop_valid <= 1'b1;
        prop_data.row <= current.position.row;
        prop_data.col <= {current.position.word, current_lane, 1'b0};
        prop_data.f[0] <= propagate(left_column, left_column);
        prop_data.f[1] <= propagate(left_column, right_column);
        prop_data.eol <= current.position.last_word && current_lane == LAST_LANE;
        prop_data.eop <= current.position.last_word && current.position.last_row && current_lane == LAST_LANE;
        current_lane <= current_lane + LANE_W'(1);
      end
      if (current_free) begin
        current_valid <= sum_pop;
        current_lane  <= '0;
      end
      if (sum_pop) begin
        current <= sum_head;
      end
      if (abort) begin
        current_valid <= 1'b0;
        prop_valid <= 1'b0;
      end
    end
  end

  assign req_valid = request_valid;
  assign req_addr = request_addr;

  assign prop.valid = prop_valid;
  assign prop.data = prop_data;

  assign idle = !filling && !issuing && !request_valid && outstanding == '0 && !upper_arrives &&
      !lower_arrives && !sum_ready && !sum_valid && !current_valid && !prop_valid;

`ifndef SYNTHESIS
  // Check the row slots and the sum buffer
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding != '0)
  else $error("dof_lvl_upsample: coarse answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) sum_ready |-> sum_in_ready)
  else $error("dof_lvl_upsample: column sums with no free entry");

  assert property (@(posedge clk) disable iff (!rst_n) reserved >= sum_count)
  else $error("dof_lvl_upsample: %0d sums held for %0d reserved", sum_count, reserved);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid |-> {1'b0, filled} < retired + (ROW_W + 1)'(SLOTS))
  else $error("dof_lvl_upsample: row %0d written over a row still in use", filled);

  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle && level < 2'd2)
  else $error("dof_lvl_upsample: pass started busy or at level %0d", level);
`endif

endmodule
