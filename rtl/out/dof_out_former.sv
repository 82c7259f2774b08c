// L0 record former

module dof_out_former
  import dof_pkg::*;
#(
    parameter int unsigned WORD_SLOTS = 4,
    parameter int unsigned RESIDUAL_W = 40
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    abort,
    input logic       [       3:0] gradient_shift,
    input logic       [       3:0] residual_shift,
    input logic                    start,
    input logic       [ ROW_W-1:0] row_first,
    input logic       [ ROW_W-1:0] row_last,
    input logic       [ COL_W-1:0] col_first,
    input logic       [ COL_W-1:0] col_last,
    input row_owner_e [TILE_H-1:0] owner,

    dof_stream_if.dst      sor,
    dof_mem_port_if.client rec_former,

    output logic                  sink_done,
    output logic [RESIDUAL_W-1:0] pass_residual,
    output logic                  idle
);

  localparam int unsigned PAIRS = TILE_W / LANES;
  localparam int unsigned WORD_PAIRS = REC_WORD_PX / LANES;
  localparam int unsigned ROW_WORDS = TILE_W / REC_WORD_PX;
  localparam int unsigned WORD_W = $clog2(ROW_WORDS);
  localparam int unsigned LANE_W = $clog2(WORD_PAIRS);
  localparam int unsigned BEAT_W = LANES * REC_W;
  localparam int unsigned CREDITS = WORD_SLOTS * WORD_PAIRS;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned PRODUCT_W = 2 * FLOW_W;
  localparam int unsigned RESIDUAL_LO_W = 32;
  localparam int unsigned RES8_W = PRODUCT_W - 8;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_H - 1);
  localparam logic [COL_W-1:0] LAST_PAIR = COL_W'(PAIRS - 1);
  localparam logic [COL_W-1:0] CORE_FIRST = COL_W'(HALO);
  localparam logic [COL_W-1:0] CORE_COL_LAST = COL_W'(HALO + CORE_W - 1);
  localparam logic [ROW_W-1:0] CORE_ROW_LAST = ROW_W'(HALO + CORE_H - 1);

  typedef struct packed {
    logic                  last;
    logic [ROW_W-1:0]      row;
    logic [WORD_W-1:0]     word;
    logic [REC_WORD_W-1:0] data;
  } word_entry_t;

  // Pass position and core bounds
  logic        [                   ROW_W-1:0]             in_row;
  logic        [                   COL_W-1:0]             in_pair;
  logic        [                   ROW_W-1:0]             core_row_first;
  logic        [                   ROW_W-1:0]             core_row_last;
  logic        [                   COL_W-1:0]             core_col_first;
  logic        [                   COL_W-1:0]             core_col_last;

  // Input buffer
  logic                                                   beat_valid;
  logic                                                   beat_ready;
  sor_beat_t                                              beat;
  logic                                                   take;
  logic        [                CREDIT_W-1:0]             inflight;
  logic                                                   word_written;

  // Stage 1 products
  logic                                                   s1_valid;
  logic                                                   s1_last;
  logic        [                   ROW_W-1:0]             s1_row;
  logic        [                   COL_W-1:0]             s1_pair;
  logic        [                   LANES-1:0]             s1_core;
  logic signed [               PRODUCT_W-1:0]             s1_ix_u           [LANES];
  logic signed [               PRODUCT_W-1:0]             s1_iy_v           [LANES];
  logic        [               PRODUCT_W-1:0]             s1_ix_ix          [LANES];
  logic        [               PRODUCT_W-1:0]             s1_iy_iy          [LANES];
  logic signed [                    FLOW_W:0]             s1_temporal       [LANES];
  record_t     [                   LANES-1:0]             s1_record;
  logic        [                   LANES-1:0]             s1_weight;

  // Stage 2 partial sums
  logic                                                   s2_valid;
  logic                                                   s2_last;
  logic        [                   ROW_W-1:0]             s2_row;
  logic        [                   COL_W-1:0]             s2_pair;
  logic        [                   LANES-1:0]             s2_core;
  logic signed [               PRODUCT_W-1:0]             s2_flow_sum       [LANES];
  logic signed [               PRODUCT_W-1:0]             s2_temporal       [LANES];
  logic        [               PRODUCT_W-1:0]             s2_gradient_sq    [LANES];
  record_t     [                   LANES-1:0]             s2_record;
  logic        [                   LANES-1:0]             s2_weight;

  // Stage 3 numerator and gradient score
  logic                                                   s3_valid;
  logic                                                   s3_last;
  logic        [                   ROW_W-1:0]             s3_row;
  logic        [                   COL_W-1:0]             s3_pair;
  logic        [                   LANES-1:0]             s3_core;
  logic signed [               PRODUCT_W-1:0]             s3_numerator      [LANES];
  logic        [                   LANES-1:0][CONF_W-1:0] s3_gradient_score;
  record_t     [                   LANES-1:0]             s3_record;
  logic        [                   LANES-1:0]             s3_weight;

  // Stage 4 residual
  logic                                                   s4_valid;
  logic                                                   s4_last;
  logic        [                   ROW_W-1:0]             s4_row;
  logic        [                   COL_W-1:0]             s4_pair;
  logic        [                   LANES-1:0]             s4_core;
  logic        [               PRODUCT_W-1:0]             s4_residual       [LANES];
  logic        [                   LANES-1:0][CONF_W-1:0] s4_gradient_score;
  record_t     [                   LANES-1:0]             s4_record;
  logic        [                   LANES-1:0]             s4_weight;

  // Stage 5 residual score
  logic                                                   s5_valid;
  logic                                                   s5_last;
  logic        [                   ROW_W-1:0]             s5_row;
  logic        [                   COL_W-1:0]             s5_pair;
  logic        [                   LANES-1:0]             s5_core;
  logic        [                  RES8_W-1:0]             s5_residual8      [LANES];
  logic        [                    CONF_W:0]             s5_residual_room  [LANES];
  logic        [                   LANES-1:0][CONF_W-1:0] s5_gradient_score;
  record_t     [                   LANES-1:0]             s5_record;
  logic        [                   LANES-1:0]             s5_weight;

  // Stage 6 confidence
  logic                                                   s6_valid;
  logic                                                   s6_last;
  logic        [                   ROW_W-1:0]             s6_row;
  logic        [                   COL_W-1:0]             s6_pair;
  logic        [                   LANES-1:0]             s6_core;
  logic        [                  RES8_W-1:0]             s6_residual8      [LANES];
  record_t     [                   LANES-1:0]             s6_record;

  // Stage 7 records and residual contribution
  logic                                                   s7_valid;
  logic                                                   s7_last;
  logic        [                   ROW_W-1:0]             s7_row;
  logic        [                   COL_W-1:0]             s7_pair;
  logic        [                    RES8_W:0]             s7_contribution;
  record_t     [                   LANES-1:0]             s7_record;

  // Residual sum of the pass
  logic        [           RESIDUAL_LO_W-1:0]             residual_low;
  logic        [RESIDUAL_W-RESIDUAL_LO_W-1:0]             residual_high;
  logic                                                   residual_carry;
  logic        [             RESIDUAL_LO_W:0]             residual_low_sum;

  // Word assembly and write
  logic        [                  LANE_W-1:0]             assembly_count;
  logic        [       REC_WORD_W-BEAT_W-1:0]             assembly;
  word_entry_t                                            word_in;
  logic                                                   word_push;
  logic                                                   word_in_ready;
  logic                                                   word_valid;
  logic                                                   word_load;
  word_entry_t                                            word_head;
  logic        [    $clog2(WORD_SLOTS+1)-1:0]             word_count;
  logic                                                   request_valid;
  word_entry_t                                            request;
  logic                                                   request_accept;

  // Buffer the cascade output
  dof_skid #(
      .WIDTH($bits(sor_beat_t))
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sor.valid),
      .in_ready (sor.ready),
      .in_data  (sor.data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  // Admit a beat only when its word will find room in the word buffer
  // The request register is not counted as room, because a word whose row still belongs to the
  // drain cannot move into it.
  assign take = beat_valid && !abort && inflight < CREDIT_W'(CREDITS);
  assign beat_ready = abort || inflight < CREDIT_W'(CREDITS);
  assign word_written = request_accept;

  // Track the pass position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row <= '0;
      in_pair <= '0;
      core_row_first <= '0;
      core_row_last <= '0;
      core_col_first <= '0;
      core_col_last <= '0;
      inflight <= '0;
    end else begin
      if (start) begin
        in_row <= '0;
        in_pair <= '0;
        core_row_first <= (row_first > CORE_FIRST) ? row_first : CORE_FIRST;
        core_row_last <= (row_last < CORE_ROW_LAST) ? row_last : CORE_ROW_LAST;
        core_col_first <= (col_first > CORE_FIRST) ? col_first : CORE_FIRST;
        core_col_last <= (col_last < CORE_COL_LAST) ? col_last : CORE_COL_LAST;
      end else if (take) begin
        if (in_pair == LAST_PAIR) begin
          in_pair <= '0;
          in_row  <= in_row + ROW_W'(1);
        end else begin
          in_pair <= in_pair + COL_W'(1);
        end
      end
      if (abort) begin
        inflight <= '0;
      end else begin
        inflight <= inflight + CREDIT_W'(take) - (word_written ? CREDIT_W'(WORD_PAIRS) : '0);
      end
    end
  end

  // Multiply the gradients and flow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_last <= in_row == LAST_ROW && in_pair == LAST_PAIR;
      s1_row  <= in_row;
      s1_pair <= in_pair;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        s1_core[lane] <= in_row >= core_row_first && in_row <= core_row_last &&
            {in_pair, 1'(lane)} >= {1'b0, core_col_first} &&
            {in_pair, 1'(lane)} <= {1'b0, core_col_last};
        s1_ix_u[lane] <= beat.g[lane].ix * beat.f[lane].u;
        s1_iy_v[lane] <= beat.g[lane].iy * beat.f[lane].v;
        s1_ix_ix[lane] <= PRODUCT_W'(beat.g[lane].ix * beat.g[lane].ix);
        s1_iy_iy[lane] <= PRODUCT_W'(beat.g[lane].iy * beat.g[lane].iy);
        s1_temporal[lane] <= (FLOW_W + 1)'(beat.g[lane].itp) + (FLOW_W + 1)'(beat.f[lane].x);
        s1_weight[lane] <= beat.g[lane].w;
        s1_record[lane].u <= beat.f[lane].u;
        s1_record[lane].v <= beat.f[lane].v;
        s1_record[lane].xi <= beat.f[lane].x;
        s1_record[lane].conf <= '0;
        s1_record[lane].flags <= '0;
        s1_record[lane].flags[FLAG_WZERO] <= !beat.g[lane].w;
        s1_record[lane].flags[FLAG_WARP_INVALID] <= beat.g[lane].flags.warp_invalid;
        s1_record[lane].flags[FLAG_INPUT_BAD] <= beat.g[lane].flags.input_bad;
        s1_record[lane].flags[FLAG_FLOW_SAT] <= beat.sat[lane];
      end
    end
  end

  // Compute the residual, scores and confidence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !abort;
      s3_valid <= s2_valid && !abort;
      s4_valid <= s3_valid && !abort;
      s5_valid <= s4_valid && !abort;
      s6_valid <= s5_valid && !abort;
      s7_valid <= s6_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    // Add the flow products
    s2_last <= s1_last;
    s2_row <= s1_row;
    s2_pair <= s1_pair;
    s2_core <= s1_core;
    s2_record <= s1_record;
    s2_weight <= s1_weight;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s2_flow_sum[lane] <= s1_ix_u[lane] + s1_iy_v[lane];
      s2_temporal[lane] <= PRODUCT_W'(s1_temporal[lane]) <<< 8;
      s2_gradient_sq[lane] <= s1_ix_ix[lane] + s1_iy_iy[lane];
    end

    // Add the temporal term and score the gradient
    s3_last <= s2_last;
    s3_row <= s2_row;
    s3_pair <= s2_pair;
    s3_core <= s2_core;
    s3_record <= s2_record;
    s3_weight <= s2_weight;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s3_numerator[lane] <= s2_flow_sum[lane] + s2_temporal[lane];
      s3_gradient_score[lane] <= saturate_score(s2_gradient_sq[lane] >> gradient_shift);
    end

    // Take the magnitude
    s4_last <= s3_last;
    s4_row <= s3_row;
    s4_pair <= s3_pair;
    s4_core <= s3_core;
    s4_record <= s3_record;
    s4_weight <= s3_weight;
    s4_gradient_score <= s3_gradient_score;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s4_residual[lane] <= s3_numerator[lane][PRODUCT_W-1] ? -s3_numerator[lane] : s3_numerator[lane];
    end

    // Score the residual
    s5_last <= s4_last;
    s5_row <= s4_row;
    s5_pair <= s4_pair;
    s5_core <= s4_core;
    s5_record <= s4_record;
    s5_weight <= s4_weight;
    s5_gradient_score <= s4_gradient_score;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s5_residual8[lane] <= RES8_W'(s4_residual[lane] >> 8);
      s5_residual_room[lane] <= 9'd256 - {1'b0, saturate_score(
          s4_residual[lane] >> (5'd8 + {1'b0, residual_shift})
      )};
    end

    // Form the confidence
    s6_last <= s5_last;
    s6_row <= s5_row;
    s6_pair <= s5_pair;
    s6_core <= s5_core;
    s6_residual8 <= s5_residual8;
    s6_record <= s5_record;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s6_record[lane].conf <= s5_weight[lane] ?
          confidence(s5_gradient_score[lane], s5_residual_room[lane]) : '0;
    end

    // Keep the residual of core pixels with confidence
    s7_last <= s6_last;
    s7_row <= s6_row;
    s7_pair <= s6_pair;
    s7_record <= s6_record;
    s7_contribution <= ((s6_core[0] && s6_record[0].conf != '0) ? {1'b0, s6_residual8[0]} : '0) +
        ((s6_core[1] && s6_record[1].conf != '0) ? {1'b0, s6_residual8[1]} : '0);
  end

  // Accumulate the residual of the pass
  // The high part takes the carry one cycle later, so the sum settles two cycles after the
  // pass's last beat, before that beat's word can be written.
  assign residual_low_sum = {1'b0, residual_low} + (RESIDUAL_LO_W + 1)'(s7_contribution);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residual_low <= '0;
      residual_high <= '0;
      residual_carry <= 1'b0;
      pass_residual <= '0;
      sink_done <= 1'b0;
    end else begin
      residual_carry <= 1'b0;
      if (start) begin
        residual_low  <= '0;
        residual_high <= '0;
      end else begin
        if (s7_valid) begin
          residual_low   <= residual_low_sum[RESIDUAL_LO_W-1:0];
          residual_carry <= residual_low_sum[RESIDUAL_LO_W];
        end
        residual_high <= residual_high + (RESIDUAL_W - RESIDUAL_LO_W)'(residual_carry);
      end
      sink_done <= request_accept && request.last;
      if (request_accept && request.last) begin
        pass_residual <= {residual_high, residual_low};
      end
    end
  end

  // Assemble words of eight records
  assign word_push = s7_valid && assembly_count == LANE_W'(WORD_PAIRS - 1);
  assign word_in.last = s7_last;
  assign word_in.row = s7_row;
  assign word_in.word = WORD_W'(s7_pair >> LANE_W);
  assign word_in.data = {s7_record, assembly};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assembly_count <= '0;
    end else if (abort || start) begin
      assembly_count <= '0;
    end else if (s7_valid) begin
      assembly_count <= assembly_count + LANE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (s7_valid) begin
      assembly <= {s7_record, assembly[REC_WORD_W-BEAT_W-1:BEAT_W]};
    end
  end

  dof_fifo #(
      .WIDTH($bits(word_entry_t)),
      .DEPTH(WORD_SLOTS)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push && !abort),
      .in_ready (word_in_ready),
      .in_data  (word_in),
      .out_valid(word_valid),
      .out_ready(word_load || abort),
      .out_data (word_head),
      .count    (word_count)
  );

  // Write a word once its row belongs to the solver
  assign word_load = word_valid && (!request_valid || rec_former.req_ready) && !abort &&
      owner[word_head.row] == ROW_OWN_SOLVER;
  assign request_accept = request_valid && rec_former.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      request <= '0;
    end else begin
      if (request_accept || abort) begin
        request_valid <= 1'b0;
      end
      if (word_load) begin
        request_valid <= 1'b1;
        request <= word_head;
      end
    end
  end

  assign rec_former.req_valid = request_valid;
  assign rec_former.req_we = 1'b1;
  assign rec_former.req_addr = {request.row, request.word};
  assign rec_former.req_wdata = request.data;

  assign idle = !beat_valid && !s1_valid && !s2_valid && !s3_valid && !s4_valid && !s5_valid &&
      !s6_valid && !s7_valid && assembly_count == '0 && !word_valid && !request_valid;

  function automatic logic [CONF_W-1:0] saturate_score(input logic [PRODUCT_W-1:0] value);
    return (value > PRODUCT_W'(255)) ? 8'd255 : value[CONF_W-1:0];
  endfunction

  function automatic logic [CONF_W-1:0] confidence(input logic [CONF_W-1:0] gradient_score,
                                                   input logic [CONF_W:0] residual_room);
    return CONF_W'(({{(CONF_W + 1) {1'b0}}, gradient_score} * {{CONF_W{1'b0}}, residual_room}) >> CONF_W);
  endfunction

`ifndef SYNTHESIS
  // Check the word buffer and the accumulator
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   32'(inflight) >= WORD_PAIRS * 32'(word_count))
  else $error("dof_out_former: %0d words held for %0d beats", word_count, inflight);

  assert property (@(posedge clk) disable iff (!rst_n) word_push && !abort |-> word_in_ready)
  else $error("dof_out_former: word formed with no free slot");

  assert property (@(posedge clk) disable iff (!rst_n)
                   request_accept && request.last |-> !s7_valid && !residual_carry)
  else $error("dof_out_former: pass residual taken before it settled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> beat.row == in_row && beat.col == {in_pair[COL_W-2:0], 1'b0})
  else
    $error(
        "dof_out_former: beat at row %0d column %0d, expected row %0d pair %0d",
        beat.row,
        beat.col,
        in_row,
        in_pair
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> beat.eop == (in_row == LAST_ROW && in_pair == LAST_PAIR) &&
                   beat.eol == (in_pair == LAST_PAIR))
  else $error("dof_out_former: eol or eop out of place");
`endif

endmodule
