// SOR stage

module dof_sor_stage
  import dof_pkg::*;
  import dof_sor_pkg::*;
#(
    parameter bit SUMS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Pass settings
    input logic         [PAIR_W-1:0] last_pair,
    input logic         [ ROW_W-1:0] last_row,
    input logic         [       1:0] omega,
    input logic         [  SQ_W-1:0] lambda_sq,
    input core_window_t              core,

    // Upstream row-lag buffer
    input  logic                    in_ready,
    input  logic       [ ROW_W-1:0] in_row,
    input  logic       [PAIR_W-1:0] in_pair,
    output logic                    in_step,
    input  lag_word_t               in_own,
    input  flow_pair_t              in_lower,

    // Downstream space
    output logic              out_claim,
    output logic [ ROW_W-1:0] claim_row,
    output logic [PAIR_W-1:0] claim_pair,
    input  logic              out_space,

    // Results
    output logic                   out_valid,
    output lag_word_t              out_word,
    output logic      [ LANES-1:0] out_saturated,
    output logic      [ ROW_W-1:0] out_row,
    output logic      [PAIR_W-1:0] out_pair,

    // Pass status
    output logic [SUM_W-1:0] update_sum,
    output logic             sum_done,
    output logic             saturated_seen
);

  localparam int unsigned WINDOW = 3;
  localparam int unsigned DELAY_DEPTH = 32;
  localparam int unsigned DELAY_W = $clog2(DELAY_DEPTH);
  localparam int unsigned FLOW_PAIR_W = $bits(flow_pair_t);
  localparam int unsigned GRAD_PAIR_W = $bits(grad_pair_t);

  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [PAIR_W-1:0] pair;
  } position_t;

  // Choose the next step
  // A step reads one pair ahead of the pair it completes, so the last pair of every row is
  // computed by the first step of the next row, and the pass ends with one step past its
  // last row that reads nothing.
  // Steps do not wait for the own-row entry they read. It was started 31 or more steps earlier
  // (a 64-pixel row) and can be read 21 cycles after its start, which a checker asserts.
  logic in_pass;
  logic started;
  logic tail_done;
  logic tail_step;
  logic space_ok;
  logic step;
  position_t previous;

  assign in_pass = in_row <= last_row;
  assign space_ok = !started || out_space;
  assign tail_step = !in_pass && started && !tail_done;
  assign step = space_ok && (in_pass ? in_ready : tail_step);
  assign in_step = step && in_pass;
  assign out_claim = step && started;
  assign claim_row = previous.row;
  assign claim_pair = previous.pair;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      started   <= 1'b0;
      tail_done <= 1'b0;
      previous  <= '0;
    end else if (step) begin
      started   <= 1'b1;
      tail_done <= !in_pass;
      previous  <= '{row: in_row, pair: in_pair};
    end
  end

  // Track steps to the datapath
  logic fetch_q;
  logic compute_q1;
  logic compute_q2;
  position_t position_q1;
  position_t position_q2;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_q <= 1'b0;
      compute_q1 <= 1'b0;
      compute_q2 <= 1'b0;
    end else begin
      fetch_q <= step;
      compute_q1 <= out_claim;
      compute_q2 <= compute_q1;
    end
  end

  always_ff @(posedge clk) begin
    position_q1 <= previous;
    position_q2 <= position_q1;
  end

  // Read the previous output row
  logic upper_re;
  logic [FLOW_PAIR_W-1:0] upper_rdata;

  assign upper_re = in_step && in_row != '0;

  dof_rf_1r1w #(
      .DEPTH(MAX_PAIRS),
      .WIDTH(FLOW_PAIR_W)
  ) u_own_row (
      .clk  (clk),
      .we   (out_valid),
      .waddr(out_pair),
      .wdata(out_word.f),
      .re   (upper_re),
      .raddr(in_pair),
      .rdata(upper_rdata)
  );

  // Shift the neighbour windows
  flow_pair_t own_window  [  WINDOW];
  flow_pair_t lower_window[  WINDOW];
  flow_pair_t upper_window[  WINDOW];
  grad_pair_t grad_window [WINDOW-1];

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      for (int i = 0; i < WINDOW - 1; i++) begin
        own_window[i]   <= own_window[i+1];
        lower_window[i] <= lower_window[i+1];
        upper_window[i] <= upper_window[i+1];
      end
      own_window[WINDOW-1] <= in_own.f;
      lower_window[WINDOW-1] <= in_lower;
      upper_window[WINDOW-1] <= flow_pair_t'(upper_rdata);
      grad_window[0] <= grad_window[1];
      grad_window[1] <= in_own.g;
    end
  end

  // Pick the diagonal neighbours
  // Row 0 takes its upper diagonals and the last row its lower diagonals from the incoming row
  // itself, and the outer columns are clamped to the row ends.
  logic row_first;
  logic row_last;
  logic pair_first;
  logic pair_last;
  flow_pair_t above[WINDOW];
  flow_pair_t below[WINDOW];
  flow_t up_left[LANES];
  flow_t up_right[LANES];
  flow_t low_left[LANES];
  flow_t low_right[LANES];

  assign row_first  = position_q2.row == '0;
  assign row_last   = position_q2.row == last_row;
  assign pair_first = position_q2.pair == '0;
  assign pair_last  = position_q2.pair == last_pair;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      above[i] = row_first ? own_window[i] : upper_window[i];
      below[i] = row_last ? own_window[i] : lower_window[i];
    end
    up_left[0]   = pair_first ? above[1][0] : above[0][1];
    up_right[0]  = above[1][1];
    low_left[0]  = pair_first ? below[1][0] : below[0][1];
    low_right[0] = below[1][1];
    up_left[1]   = above[1][0];
    up_right[1]  = pair_last ? above[1][1] : above[2][0];
    low_left[1]  = below[1][0];
    low_right[1] = pair_last ? below[1][1] : below[2][0];
  end

  // Update both lanes
  logic [LANES-1:0] lane_early;
  logic [LANES-1:0] lane_valid;
  flow_pair_t new_pair;
  flow_pair_t old_pair;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pe_terms_t terms;

    assign terms = '{
            w: grad_window[0][lane].w,
            e: grad_window[0][lane].e,
            s1: grad_window[0][lane].s1,
            itp: grad_window[0][lane].itp,
            iy: grad_window[0][lane].iy,
            ix: grad_window[0][lane].ix
        };

    dof_sor_pe u_pe (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .in_valid     (compute_q2),
        .in_up_left   (up_left[lane]),
        .in_up_right  (up_right[lane]),
        .in_low_left  (low_left[lane]),
        .in_low_right (low_right[lane]),
        .in_old       (own_window[1][lane]),
        .in_terms     (terms),
        .lambda_sq    (lambda_sq),
        .omega        (omega),
        .early_valid  (lane_early[lane]),
        .out_valid    (lane_valid[lane]),
        .out_new      (new_pair[lane]),
        .out_old      (old_pair[lane]),
        .out_saturated(out_saturated[lane])
    );
  end

  // Lanes run in lock step, so lane 0 carries the valid for both
  logic unused_lane_valid;

  assign out_valid = lane_valid[0];
  assign unused_lane_valid = lane_valid[1] ^ lane_early[1];
  assign out_word.f = new_pair;

  // Delay the gradient words alongside the datapath
  logic [DELAY_W-1:0] delay_wr_pointer;
  logic [DELAY_W-1:0] delay_rd_pointer;
  logic [GRAD_PAIR_W-1:0] delay_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      delay_wr_pointer <= '0;
      delay_rd_pointer <= '0;
    end else begin
      if (compute_q2) begin
        delay_wr_pointer <= delay_wr_pointer + DELAY_W'(1);
      end
      if (lane_early[0]) begin
        delay_rd_pointer <= delay_rd_pointer + DELAY_W'(1);
      end
    end
  end

  dof_rf_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(GRAD_PAIR_W)
  ) u_grad_delay (
      .clk  (clk),
      .we   (compute_q2),
      .waddr(delay_wr_pointer),
      .wdata(grad_window[0]),
      .re   (lane_early[0]),
      .raddr(delay_rd_pointer),
      .rdata(delay_rdata)
  );

  assign out_word.g = grad_pair_t'(delay_rdata);

  // Count output pairs
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_row  <= '0;
      out_pair <= '0;
    end else if (out_valid) begin
      if (out_pair == last_pair) begin
        out_pair <= '0;
        out_row  <= out_row + ROW_W'(1);
      end else begin
        out_pair <= out_pair + PAIR_W'(1);
      end
    end
  end

  // Note saturation
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      saturated_seen <= 1'b0;
    end else if (out_valid && |out_saturated) begin
      saturated_seen <= 1'b1;
    end
  end

  // Sum the update over the core
  if (SUMS) begin : g_sums
    dof_sor_sum u_sum (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .last_pair (last_pair),
        .last_row  (last_row),
        .core      (core),
        .in_valid  (out_valid),
        .in_row    (out_row),
        .in_pair   (out_pair),
        .in_new    (new_pair),
        .in_old    (old_pair),
        .update_sum(update_sum),
        .sum_done  (sum_done)
    );
  end else begin : g_no_sums
    logic unused_sum_inputs;

    assign unused_sum_inputs = ^{core, old_pair};
    assign update_sum = '0;
    assign sum_done = 1'b0;
  end

endmodule
