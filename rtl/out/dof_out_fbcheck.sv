// Forward-backward check pipeline

module dof_out_fbcheck
  import dof_pkg::*;
#(
    parameter int unsigned SIDE_W = 2,
    parameter int unsigned OUT_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Job and tile settings, stable while pairs are in flight
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic [FB_ALPHA_W-1:0] alpha,
    input logic [ FB_BETA_W-1:0] beta,
    input logic [    CONF_W-1:0] conf_cap,
    input logic                  prior_rej,

    // Pixel pairs from the drain
    input  logic                 in_valid,
    output logic                 in_ready,
    input  record_t [ LANES-1:0] in_pixels,
    input  logic    [ LANES-1:0] in_written,
    input  logic    [ DIM_W-1:0] in_col,
    input  logic    [ DIM_W-1:0] in_row,
    input  logic                 in_row_end,
    input  logic    [SIDE_W-1:0] in_side,

    // Tap reads to the ring
    output logic    [LANES-1:0]              tap_read,
    output logic    [LANES-1:0][  DIM_W-1:0] tap_x,
    output logic    [LANES-1:0][  DIM_W-1:0] tap_y,
    input  fb_tap_t [LANES-1:0][FB_TAPS-1:0] tap_data,
    output logic                             row_done,
    output logic    [DIM_W-1:0]              done_row,

    // Checked pairs
    output logic                 out_valid,
    input  logic                 out_ready,
    output record_t [ LANES-1:0] out_pixels,
    output logic    [ LANES-1:0] out_uncounted,
    output logic    [SIDE_W-1:0] out_side,

    output logic idle
);

  localparam int unsigned PX_W = DIM_W + OUT_FRAC + 1;
  localparam int unsigned WEIGHT_W = 2 * OUT_FRAC + 1;
  localparam int unsigned PRODUCT_W = WEIGHT_W + FLOW_W;
  localparam int unsigned SAMPLE_SUM_W = PRODUCT_W + 2;
  localparam int unsigned SAMPLE_SHIFT = 2 * OUT_FRAC;
  localparam int unsigned SQUARE_W = 2 * FLOW_W - 1;
  localparam int unsigned ENERGY_W = 32;
  localparam int unsigned MARGIN_W = ENERGY_W + 2;
  localparam int unsigned HELD_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BUFFER_W = LANES * REC_W + LANES + SIDE_W;
  localparam int unsigned SQUARES = 6;
  localparam logic signed [FLOW_W-1:0] FLOW_LIMIT = FLOW_W'(FB_FLOW_LIMIT);
  localparam logic [OUT_FRAC:0] FRAC_ONE = (OUT_FRAC + 1)'(1 << OUT_FRAC);

  // Stages, each one register: A takes the pair, C presents the tap reads, G takes the answer,
  // R holds the threshold and decides the outcome on its way into the output buffer.
  localparam int unsigned ST_A = 0;
  localparam int unsigned ST_B = ST_A + 1;
  localparam int unsigned ST_C = ST_B + 1;
  localparam int unsigned ST_G = ST_C + FB_TAP_LATENCY + 1;
  localparam int unsigned ST_H = ST_G + 1;
  localparam int unsigned ST_I = ST_H + 1;
  localparam int unsigned ST_J = ST_I + 1;
  localparam int unsigned ST_K = ST_J + 1;
  localparam int unsigned ST_L = ST_K + 1;
  localparam int unsigned ST_M = ST_L + 1;
  localparam int unsigned ST_N = ST_M + 1;
  localparam int unsigned ST_O = ST_N + 1;
  localparam int unsigned ST_P = ST_O + 1;
  localparam int unsigned ST_R = ST_P + 1;
  localparam int unsigned STAGES = ST_R + 1;
  localparam int unsigned WEIGHT_STAGES = ST_G - ST_C;

  typedef struct packed {
    record_t rec;
    logic    written;
    logic    outside;
    logic    tapped;
    logic    failed;
    logic    invalid;
  } lane_ctx_t;

  typedef struct packed {
    lane_ctx_t [LANES-1:0] lane;
    logic [SIDE_W-1:0] side;
    logic [DIM_W-1:0] row;
    logic row_end;
  } pair_ctx_t;

  typedef enum logic [1:0] {
    OUTCOME_CONSISTENT,
    OUTCOME_OCCLUDED,
    OUTCOME_UNCHECKED,
    OUTCOME_READ_ERR
  } outcome_e;

  // Pipeline control
  logic [STAGES-1:0] valid;
  pair_ctx_t [STAGES-1:0] ctx;
  logic accept;
  logic [HELD_W-1:0] held;
  logic push;
  logic push_ready;
  logic pop;
  logic [$clog2(OUT_DEPTH+1)-1:0] buffered;

  // Frame limits of p and the absolute tolerance
  logic signed [PX_W-1:0] limit_x;
  logic signed [PX_W-1:0] limit_y;
  logic signed [MARGIN_W-1:0] beta_margin;

  // Position and taps
  logic [DIM_W-1:0] a_col[LANES];
  logic signed [PX_W-1:0] b_px[LANES];
  logic signed [PX_W-1:0] b_py[LANES];
  logic [LANES-1:0] b_outside;
  logic [LANES-1:0] b_tapped;
  logic [OUT_FRAC-1:0] c_fx[LANES];
  logic [OUT_FRAC-1:0] c_fy[LANES];
  logic [OUT_FRAC:0] c_fx_rest[LANES];
  logic [OUT_FRAC:0] c_fy_rest[LANES];
  logic [WEIGHT_STAGES-1:0][LANES-1:0][FB_TAPS-1:0][WEIGHT_W-1:0] weight;
  logic [LANES-1:0][FB_TAPS-1:0] g_used;
  logic [LANES-1:0][FB_TAPS-1:0] g_err;
  logic [LANES-1:0][FB_TAPS-1:0] g_valid;
  fb_tap_t [LANES-1:0][FB_TAPS-1:0] g_tap;

  // Bilinear sample
  logic signed [PRODUCT_W-1:0] h_product_u[LANES][FB_TAPS];
  logic signed [PRODUCT_W-1:0] h_product_v[LANES][FB_TAPS];
  logic signed [SAMPLE_SUM_W-1:0] i_half_u[LANES][2];
  logic signed [SAMPLE_SUM_W-1:0] i_half_v[LANES][2];
  logic signed [SAMPLE_SUM_W-1:0] j_sum_u[LANES];
  logic signed [SAMPLE_SUM_W-1:0] j_sum_v[LANES];
  logic signed [FLOW_W-1:0] k_pu[LANES];
  logic signed [FLOW_W-1:0] k_pv[LANES];

  // Consistency test
  logic signed [FLOW_W-1:0] l_pu[LANES];
  logic signed [FLOW_W-1:0] l_pv[LANES];
  logic signed [FLOW_W-1:0] l_du[LANES];
  logic signed [FLOW_W-1:0] l_dv[LANES];
  logic [SQUARE_W-1:0] m_square[LANES][SQUARES];
  logic [ENERGY_W-1:0] n_diff[LANES];
  logic [ENERGY_W-1:0] n_prior[LANES];
  logic [ENERGY_W-1:0] n_flow[LANES];
  logic signed [MARGIN_W-1:0] o_margin[LANES];
  logic [ENERGY_W-1:0] o_energy[LANES];
  logic signed [MARGIN_W-1:0] p_margin[LANES];
  logic [ENERGY_W-1:0] p_low[LANES];
  logic [ENERGY_W-1:0] p_high[LANES];
  logic signed [MARGIN_W-1:0] r_margin[LANES];
  logic [ENERGY_W-1:0] r_threshold[LANES];

  // Row of the tap reads
  logic [DIM_W-1:0] c_row;

  // Outcome
  logic [LANES-1:0] r_written;
  logic [LANES-1:0] r_failed;
  logic [LANES-1:0] r_invalid;
  logic [LANES-1:0] r_outside;
  logic [LANES-1:0] r_large;
  logic [LANES-1:0] r_inconsistent;
  outcome_e [LANES-1:0] r_outcome;
  record_t [LANES-1:0] r_pixels;
  logic [LANES-1:0] r_uncounted;

  assign accept = in_valid && in_ready;
  assign in_ready = held < HELD_W'(OUT_DEPTH) && !abort;
  assign push = valid[ST_R];
  assign pop = out_valid && out_ready;
  assign idle = held == '0;

  // Count the pairs in flight and buffered
  // A pair is taken only when the output buffer has room for it and for every pair ahead of it,
  // because the ring answers at a fixed latency and the pipeline cannot stall.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(accept) - HELD_W'(pop);
    end
  end

  // Form the job's limits
  always_ff @(posedge clk) begin
    limit_x <= PX_W'({width - DIM_W'(1), OUT_FRAC'(0)});
    limit_y <= PX_W'({height - DIM_W'(1), OUT_FRAC'(0)});
    beta_margin <= MARGIN_W'({beta, FB_BETA_SHIFT'(0)});
  end

  // Move the pairs along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    ctx[ST_A].side <= in_side;
    ctx[ST_A].row <= in_row;
    ctx[ST_A].row_end <= in_row_end;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      ctx[ST_A].lane[lane] <= '0;
      ctx[ST_A].lane[lane].rec <= in_pixels[lane];
      ctx[ST_A].lane[lane].written <= in_written[lane];
    end
    for (int stage = 1; stage < int'(STAGES); stage++) begin
      ctx[stage] <= ctx[stage-1];
    end

    // Add each pixel's findings as they are made
    for (int lane = 0; lane < int'(LANES); lane++) begin
      ctx[ST_C].lane[lane].outside <= b_outside[lane];
      ctx[ST_C].lane[lane].tapped <= b_tapped[lane];
      ctx[ST_H].lane[lane].failed <= ctx[ST_G].lane[lane].tapped && |(g_used[lane] & g_err[lane]);
      ctx[ST_H].lane[lane].invalid <= ctx[ST_G].lane[lane].tapped &&
          |(g_used[lane] & ~g_valid[lane]);
    end
  end

  // Place p in the previous frame
  // The lane 0 column is always even, so lane 1 sits one column to the right.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      a_col[lane] <= in_col | DIM_W'(lane);
    end

    for (int lane = 0; lane < int'(LANES); lane++) begin
      b_px[lane] <= PX_W'({a_col[lane], OUT_FRAC'(0)}) - PX_W'(ctx[ST_A].lane[lane].rec.u);
      b_py[lane] <= PX_W'({ctx[ST_A].row, OUT_FRAC'(0)}) - PX_W'(ctx[ST_A].lane[lane].rec.v);
    end
  end

  // Read the taps of every written pixel whose flow is small and whose p is in the frame
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      b_outside[lane] = b_px[lane] < 0 || b_py[lane] < 0 || b_px[lane] > limit_x ||
          b_py[lane] > limit_y;
      b_tapped[lane] = ctx[ST_B].lane[lane].written && !b_outside[lane] &&
          !is_large(ctx[ST_B].lane[lane].rec.u) && !is_large(ctx[ST_B].lane[lane].rec.v);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_read <= '0;
    end else begin
      tap_read <= valid[ST_B] && !abort ? b_tapped : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      tap_x[lane] <= b_px[lane][PX_W-2:OUT_FRAC];
      tap_y[lane] <= b_py[lane][PX_W-2:OUT_FRAC];
      c_fx[lane] <= b_px[lane][OUT_FRAC-1:0];
      c_fy[lane] <= b_py[lane][OUT_FRAC-1:0];
      c_fx_rest[lane] <= FRAC_ONE - (OUT_FRAC + 1)'(b_px[lane][OUT_FRAC-1:0]);
      c_fy_rest[lane] <= FRAC_ONE - (OUT_FRAC + 1)'(b_py[lane][OUT_FRAC-1:0]);
    end
  end

  // Pulse row_done one cycle after the last tap read of a row
  assign c_row = ctx[ST_C].row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_done <= 1'b0;
      done_row <= '0;
    end else begin
      row_done <= valid[ST_C] && ctx[ST_C].row_end && !abort;
      done_row <= c_row;
    end
  end

  // Weigh the taps while the ring answers
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      weight[0][lane][0] <= WEIGHT_W'(c_fx_rest[lane] * c_fy_rest[lane]);
      weight[0][lane][1] <= WEIGHT_W'(c_fx[lane] * c_fy_rest[lane]);
      weight[0][lane][2] <= WEIGHT_W'(c_fx_rest[lane] * c_fy[lane]);
      weight[0][lane][3] <= WEIGHT_W'(c_fx[lane] * c_fy[lane]);
    end
    for (int stage = 1; stage < int'(WEIGHT_STAGES); stage++) begin
      weight[stage] <= weight[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    g_tap <= tap_data;
  end

  // Take only the taps with a weight
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int tap = 0; tap < int'(FB_TAPS); tap++) begin
        g_used[lane][tap]  = weight[WEIGHT_STAGES-1][lane][tap] != '0;
        g_err[lane][tap]   = g_tap[lane][tap].err;
        g_valid[lane][tap] = g_tap[lane][tap].valid;
      end
    end
  end

  // Sample the prior at p
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int tap = 0; tap < int'(FB_TAPS); tap++) begin
        h_product_u[lane][tap] <= $signed(
            {1'b0, weight[WEIGHT_STAGES-1][lane][tap]}
        ) * g_tap[lane][tap].u;
        h_product_v[lane][tap] <= $signed(
            {1'b0, weight[WEIGHT_STAGES-1][lane][tap]}
        ) * g_tap[lane][tap].v;
      end
    end

    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int half = 0; half < 2; half++) begin
        i_half_u[lane][half] <= SAMPLE_SUM_W'(h_product_u[lane][2*half]) +
            SAMPLE_SUM_W'(h_product_u[lane][2*half+1]);
        i_half_v[lane][half] <= SAMPLE_SUM_W'(h_product_v[lane][2*half]) +
            SAMPLE_SUM_W'(h_product_v[lane][2*half+1]);
      end
    end

    for (int lane = 0; lane < int'(LANES); lane++) begin
      j_sum_u[lane] <= i_half_u[lane][0] + i_half_u[lane][1];
      j_sum_v[lane] <= i_half_v[lane][0] + i_half_v[lane][1];
    end

    // The weights add up to 1024, so the rounded sample always fits 16 bits.
    for (int lane = 0; lane < int'(LANES); lane++) begin
      k_pu[lane] <= round_sample(j_sum_u[lane]);
      k_pv[lane] <= round_sample(j_sum_v[lane]);
    end
  end

  // Compare the sample with the flow
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      l_pu[lane] <= k_pu[lane];
      l_pv[lane] <= k_pv[lane];
      l_du[lane] <= sat16(48'(k_pu[lane]) - 48'(ctx[ST_K].lane[lane].rec.u));
      l_dv[lane] <= sat16(48'(k_pv[lane]) - 48'(ctx[ST_K].lane[lane].rec.v));
    end

    for (int lane = 0; lane < int'(LANES); lane++) begin
      m_square[lane][0] <= square(l_du[lane]);
      m_square[lane][1] <= square(l_dv[lane]);
      m_square[lane][2] <= square(l_pu[lane]);
      m_square[lane][3] <= square(l_pv[lane]);
      m_square[lane][4] <= square(ctx[ST_L].lane[lane].rec.u);
      m_square[lane][5] <= square(ctx[ST_L].lane[lane].rec.v);
    end

    for (int lane = 0; lane < int'(LANES); lane++) begin
      n_diff[lane]  <= ENERGY_W'(m_square[lane][0]) + ENERGY_W'(m_square[lane][1]);
      n_prior[lane] <= ENERGY_W'(m_square[lane][2]) + ENERGY_W'(m_square[lane][3]);
      n_flow[lane]  <= ENERGY_W'(m_square[lane][4]) + ENERGY_W'(m_square[lane][5]);
    end

    // S can pass 32 bits only when the flow is large, which leaves the pixel unchecked.
    for (int lane = 0; lane < int'(LANES); lane++) begin
      o_energy[lane] <= n_prior[lane] + n_flow[lane];
      o_margin[lane] <= MARGIN_W'(n_diff[lane]) - beta_margin;
    end

    // Multiply FB_ALPHA by S in two halves
    for (int lane = 0; lane < int'(LANES); lane++) begin
      p_low[lane] <= ENERGY_W'(alpha * o_energy[lane][15:0]);
      p_high[lane] <= ENERGY_W'(alpha * o_energy[lane][31:16]);
      p_margin[lane] <= o_margin[lane];
    end

    // Add the halves into T, which is below 2^32
    for (int lane = 0; lane < int'(LANES); lane++) begin
      r_threshold[lane] <= p_high[lane] + ENERGY_W'(p_low[lane][31:16]);
      r_margin[lane] <= p_margin[lane];
    end
  end

  // Decide each pixel's outcome in table order
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      r_written[lane] = ctx[ST_R].lane[lane].written;
      r_failed[lane] = ctx[ST_R].lane[lane].failed;
      r_invalid[lane] = ctx[ST_R].lane[lane].invalid;
      r_outside[lane] = ctx[ST_R].lane[lane].outside;
      r_large[lane] = is_large(ctx[ST_R].lane[lane].rec.u) || is_large(ctx[ST_R].lane[lane].rec.v);
      r_inconsistent[lane] = r_margin[lane] > $signed({2'b00, r_threshold[lane]});
      if (prior_rej) begin
        r_outcome[lane] = OUTCOME_UNCHECKED;
      end else if (r_failed[lane]) begin
        r_outcome[lane] = OUTCOME_READ_ERR;
      end else if (r_large[lane]) begin
        r_outcome[lane] = OUTCOME_UNCHECKED;
      end else if (r_outside[lane]) begin
        r_outcome[lane] = OUTCOME_OCCLUDED;
      end else if (r_invalid[lane]) begin
        r_outcome[lane] = OUTCOME_UNCHECKED;
      end else if (r_inconsistent[lane]) begin
        r_outcome[lane] = OUTCOME_OCCLUDED;
      end else begin
        r_outcome[lane] = OUTCOME_CONSISTENT;
      end

      r_pixels[lane] = ctx[ST_R].lane[lane].rec;
      r_pixels[lane].flags[FLAG_OCCLUDED] = r_outcome[lane] == OUTCOME_OCCLUDED;
      if (r_outcome[lane] == OUTCOME_READ_ERR) begin
        r_pixels[lane].conf = '0;
        r_pixels[lane].flags[FLAG_READ_ERR] = 1'b1;
      end
      if (r_outcome[lane] == OUTCOME_OCCLUDED && ctx[ST_R].lane[lane].rec.conf > conf_cap) begin
        r_pixels[lane].conf = conf_cap;
      end
      r_uncounted[lane] = r_written[lane] &&
          (r_outcome[lane] == OUTCOME_READ_ERR || r_outcome[lane] == OUTCOME_UNCHECKED);
    end
  end

  // Buffer the checked pairs
  dof_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(OUT_DEPTH)
  ) u_pairs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  ({r_pixels, r_uncounted, ctx[ST_R].side}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_pixels, out_uncounted, out_side}),
      .count    (buffered)
  );

  function automatic logic is_large(input logic signed [FLOW_W-1:0] value);
    return value > FLOW_LIMIT || value < -FLOW_LIMIT;
  endfunction

  function automatic logic signed [FLOW_W-1:0] round_sample(
      input logic signed [SAMPLE_SUM_W-1:0] sum);
    logic signed [SAMPLE_SUM_W-1:0] rounded;
    rounded = sum + SAMPLE_SUM_W'(1 << (SAMPLE_SHIFT - 1));
    return FLOW_W'(rounded >>> SAMPLE_SHIFT);
  endfunction

  // A square of 16 bits is at most 2^30, so 31 bits hold it.
  function automatic logic [SQUARE_W-1:0] square(input logic signed [FLOW_W-1:0] value);
    return SQUARE_W'(value * value);
  endfunction

`ifndef SYNTHESIS
  // Check the credits
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("dof_out_fbcheck: checked pair with no buffer entry free");

  assert property (@(posedge clk) disable iff (!rst_n) HELD_W'(buffered) <= held)
  else $error("dof_out_fbcheck: %0d pairs buffered for %0d held", buffered, held);
`endif

endmodule
