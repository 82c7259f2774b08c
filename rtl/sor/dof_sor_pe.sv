// SOR pixel datapath

module dof_sor_pe
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                 in_valid,
    input flow_t                in_up_left,
    input flow_t                in_up_right,
    input flow_t                in_low_left,
    input flow_t                in_low_right,
    input flow_t                in_old,
    input pe_terms_t            in_terms,
    input logic      [SQ_W-1:0] lambda_sq,
    input logic      [     1:0] omega,

    output logic  early_valid,
    output logic  out_valid,
    output flow_t out_new,
    output flow_t out_old,
    output logic  out_saturated
);

  localparam int unsigned FIELDS = 3;
  localparam int unsigned FIELD_U = 0;
  localparam int unsigned FIELD_V = 1;
  localparam int unsigned FIELD_X = 2;
  localparam int unsigned LATENCY = 18;
  localparam int unsigned SPLIT = 15;
  localparam int unsigned HIGH_W = Q_W - SPLIT;
  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned NUMER_W = 32;

  typedef logic signed [FLOW_W-1:0] field_t;
  typedef field_t [FIELDS-1:0] fields_t;

  function automatic fields_t to_fields(input flow_t flow);
    fields_t fields;
    fields[FIELD_U] = flow.u;
    fields[FIELD_V] = flow.v;
    fields[FIELD_X] = flow.x;
    return fields;
  endfunction

  function automatic flow_t to_flow(input fields_t fields);
    flow_t flow;
    flow.u = fields[FIELD_U];
    flow.v = fields[FIELD_V];
    flow.x = fields[FIELD_X];
    return flow;
  endfunction

  // Valid pipeline
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign early_valid = valid_pipe[LATENCY-2];
  assign out_valid   = valid_pipe[LATENCY-1];

  // Register inputs
  fields_t in_up_left_q;
  fields_t in_up_right_q;
  fields_t in_low_left_q;
  fields_t in_low_right_q;
  fields_t old_q0;
  slope_t slope_q0;
  recip_t recip_q0;
  logic signed [GRAD_W-1:0] temporal_grad_q0;

  always_ff @(posedge clk) begin
    in_up_left_q <= to_fields(in_up_left);
    in_up_right_q <= to_fields(in_up_right);
    in_low_left_q <= to_fields(in_low_left);
    in_low_right_q <= to_fields(in_low_right);
    old_q0 <= to_fields(in_old);
    slope_q0 <= '{iy: in_terms.iy, ix: in_terms.ix};
    recip_q0 <= '{w: in_terms.w, e: in_terms.e, s1: in_terms.s1};
    temporal_grad_q0 <= in_terms.itp;
  end

  // Add diagonal pairs
  logic signed [FLOW_W:0] upper_sum[FIELDS];
  logic signed [FLOW_W+1:0] lower_sum[FIELDS];
  fields_t old_q1;
  slope_t slope_q1;
  recip_t recip_q1;
  logic signed [GRAD_W-1:0] temporal_grad_q1;

  always_ff @(posedge clk) begin
    for (int f = 0; f < FIELDS; f++) begin
      upper_sum[f] <= (FLOW_W + 1)'(in_up_left_q[f]) + (FLOW_W + 1)'(in_up_right_q[f]);
      lower_sum[f] <= (FLOW_W + 2)'(in_low_left_q[f]) + (FLOW_W + 2)'(in_low_right_q[f]) +
          (FLOW_W + 2)'(2);
    end
    old_q1 <= old_q0;
    slope_q1 <= slope_q0;
    recip_q1 <= recip_q0;
    temporal_grad_q1 <= temporal_grad_q0;
  end

  // Average the four diagonals
  logic signed [FLOW_W+2:0] diagonal_sum[FIELDS];
  fields_t average_q2;
  fields_t old_q2;
  slope_t slope_q2;
  recip_t recip_q2;
  logic signed [GRAD_W-1:0] temporal_grad_q2;

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      diagonal_sum[f] = (FLOW_W + 3)'(upper_sum[f]) + (FLOW_W + 3)'(lower_sum[f]);
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FIELDS; f++) begin
      average_q2[f] <= diagonal_sum[f][FLOW_W+1:2];
    end
    old_q2 <= old_q1;
    slope_q2 <= slope_q1;
    recip_q2 <= recip_q1;
    temporal_grad_q2 <= temporal_grad_q1;
  end

  // Multiply gradients by the average flow
  logic signed [GRAD_W+FLOW_W-1:0] product_u;
  logic signed [GRAD_W+FLOW_W-1:0] product_v;
  logic signed [FLOW_W:0] temporal_q3;
  fields_t average_q3;
  fields_t old_q3;
  slope_t slope_q3;
  recip_t recip_q3;

  always_ff @(posedge clk) begin
    product_u <= (GRAD_W + FLOW_W)'(slope_q2.ix) * (GRAD_W + FLOW_W)'(average_q2[FIELD_U]);
    product_v <= (GRAD_W + FLOW_W)'(slope_q2.iy) * (GRAD_W + FLOW_W)'(average_q2[FIELD_V]);
    temporal_q3 <= (FLOW_W + 1)'(temporal_grad_q2) + (FLOW_W + 1)'(average_q2[FIELD_X]);
    average_q3 <= average_q2;
    old_q3 <= old_q2;
    slope_q3 <= slope_q2;
    recip_q3 <= recip_q2;
  end

  // Sum the spatial terms
  logic signed [NUMER_W-1:0] spatial_q4;
  logic signed [FLOW_W:0] temporal_q4;
  fields_t average_q4;
  fields_t old_q4;
  slope_t slope_q4;
  recip_t recip_q4;

  always_ff @(posedge clk) begin
    spatial_q4 <= NUMER_W'(product_u) + NUMER_W'(product_v);
    temporal_q4 <= temporal_q3;
    average_q4 <= average_q3;
    old_q4 <= old_q3;
    slope_q4 <= slope_q3;
    recip_q4 <= recip_q3;
  end

  // Add the temporal term
  logic signed [NUMER_W-1:0] numer_q5;
  fields_t average_q5;
  fields_t old_q5;
  slope_t slope_q5;
  recip_t recip_q5;

  always_ff @(posedge clk) begin
    numer_q5 <= spatial_q4 + (NUMER_W'(temporal_q4) <<< FLOW_FRAC);
    average_q5 <= average_q4;
    old_q5 <= old_q4;
    slope_q5 <= slope_q4;
    recip_q5 <= recip_q4;
  end

  // Multiply by the reciprocal in two halves
  // A zero data weight clears the numerator, which makes q zero after the rounding shift.
  logic signed [NUMER_W-1:0] numer_weighted;
  logic signed [RECIP_W-1:0] numer_high;
  logic signed [RECIP_W:0] recip_signed;
  logic [2*RECIP_W-1:0] partial_low;
  logic signed [2*RECIP_W-1:0] partial_high;
  logic [EXP_W:0] shift_q6;
  fields_t average_q6;
  fields_t old_q6;
  slope_t slope_q6;

  assign numer_weighted = recip_q5.w ? numer_q5 : '0;
  assign numer_high = numer_weighted[NUMER_W-1:RECIP_W];
  assign recip_signed = {1'b0, recip_q5.s1};

  always_ff @(posedge clk) begin
    partial_low <= (2 * RECIP_W)'(numer_weighted[RECIP_W-1:0]) * (2 * RECIP_W)'(recip_q5.s1);
    partial_high <= (2 * RECIP_W)'(numer_high) * (2 * RECIP_W)'(recip_signed);
    shift_q6 <= (EXP_W + 1)'(recip_q5.e) + (EXP_W + 1)'(1);
    average_q6 <= average_q5;
    old_q6 <= old_q5;
    slope_q6 <= slope_q5;
  end

  // Join the partial products
  logic signed [NUMER_W-1:0] product_high_word;
  logic signed [PRODUCT_W-1:0] product_q7;
  logic [EXP_W:0] shift_q7;
  fields_t average_q7;
  fields_t old_q7;
  slope_t slope_q7;

  assign product_high_word = partial_high + NUMER_W'(partial_low[2*RECIP_W-1:RECIP_W]);

  always_ff @(posedge clk) begin
    product_q7 <= {product_high_word, partial_low[RECIP_W-1:0]};
    shift_q7 <= shift_q6;
    average_q7 <= average_q6;
    old_q7 <= old_q6;
    slope_q7 <= slope_q6;
  end

  // Shift by the exponent
  // The shift stops one bit short of e + 2, so the rounding of q needs only an increment.
  logic signed [PRODUCT_W-1:0] scaled_q8;
  fields_t average_q8;
  fields_t old_q8;
  slope_t slope_q8;

  always_ff @(posedge clk) begin
    scaled_q8 <= product_q7 >>> shift_q7;
    average_q8 <= average_q7;
    old_q8 <= old_q7;
    slope_q8 <= slope_q7;
  end

  // Round and saturate q
  // The range tests look at bits only, so the stage holds one carry chain.
  localparam int unsigned NARROW_W = Q_W + 3;
  logic scaled_narrow;
  logic q_fits;
  logic signed [NARROW_W:0] scaled_inc;
  logic signed [NARROW_W-1:0] q_wide;
  logic unused_round_bit;
  logic signed [Q_W-1:0] q_value;
  logic signed [Q_W-1:0] q_q9;
  fields_t average_q9;
  fields_t old_q9;
  slope_t slope_q9;

  assign scaled_narrow = (scaled_q8[PRODUCT_W-1:NARROW_W-1] == '0) ||
      (scaled_q8[PRODUCT_W-1:NARROW_W-1] == '1);
  assign scaled_inc = (NARROW_W + 1)'($signed(scaled_q8[NARROW_W-1:0])) + (NARROW_W + 1)'(1);
  assign q_wide = scaled_inc[NARROW_W:1];
  assign unused_round_bit = scaled_inc[0];
  assign q_fits = scaled_narrow &&
      (q_wide[NARROW_W-1:Q_W-1] == '0 || q_wide[NARROW_W-1:Q_W-1] == '1);

  always_comb begin
    if (q_fits) begin
      q_value = q_wide[Q_W-1:0];
    end else if (scaled_q8[PRODUCT_W-1]) begin
      q_value = {1'b1, {(Q_W - 1) {1'b0}}};
    end else begin
      q_value = {1'b0, {(Q_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    q_q9 <= q_value;
    average_q9 <= average_q8;
    old_q9 <= old_q8;
    slope_q9 <= slope_q8;
  end

  // Form the correction partial products
  logic signed [SPLIT:0] q_low;
  logic signed [HIGH_W-1:0] q_high;
  logic signed [SPLIT:0] lambda_low;
  logic signed [HIGH_W:0] lambda_high;
  logic signed [GRAD_W+SPLIT:0] ix_low;
  logic signed [GRAD_W+HIGH_W-1:0] ix_high;
  logic signed [GRAD_W+SPLIT:0] iy_low;
  logic signed [GRAD_W+HIGH_W-1:0] iy_high;
  logic signed [2*SPLIT+1:0] lambda_low_low;
  logic signed [SPLIT+HIGH_W:0] lambda_low_high;
  logic signed [SPLIT+HIGH_W:0] lambda_high_low;
  logic signed [2*HIGH_W:0] lambda_high_high;
  fields_t average_q10;
  fields_t old_q10;

  assign q_low = {1'b0, q_q9[SPLIT-1:0]};
  assign q_high = q_q9[Q_W-1:SPLIT];
  assign lambda_low = {1'b0, lambda_sq[SPLIT-1:0]};
  assign lambda_high = {1'b0, lambda_sq[SQ_W-1:SPLIT]};

  always_ff @(posedge clk) begin
    ix_low <= (GRAD_W + SPLIT + 1)'(slope_q9.ix) * (GRAD_W + SPLIT + 1)'(q_low);
    ix_high <= (GRAD_W + HIGH_W)'(slope_q9.ix) * (GRAD_W + HIGH_W)'(q_high);
    iy_low <= (GRAD_W + SPLIT + 1)'(slope_q9.iy) * (GRAD_W + SPLIT + 1)'(q_low);
    iy_high <= (GRAD_W + HIGH_W)'(slope_q9.iy) * (GRAD_W + HIGH_W)'(q_high);
    lambda_low_low <= (2 * SPLIT + 2)'(lambda_low) * (2 * SPLIT + 2)'(q_low);
    lambda_low_high <= (SPLIT + HIGH_W + 1)'(lambda_low) * (SPLIT + HIGH_W + 1)'(q_high);
    lambda_high_low <= (SPLIT + HIGH_W + 1)'(lambda_high) * (SPLIT + HIGH_W + 1)'(q_low);
    lambda_high_high <= (2 * HIGH_W + 1)'(lambda_high) * (2 * HIGH_W + 1)'(q_high);
    average_q10 <= average_q9;
    old_q10 <= old_q9;
  end

  // Add rounding constants and middle terms
  localparam int unsigned FLOW_ROUND = 14;
  localparam int unsigned XI_ROUND = 22;
  logic signed [GRAD_W+SPLIT:0] u_rounded;
  logic signed [GRAD_W+SPLIT:0] v_rounded;
  logic signed [GRAD_W+HIGH_W-1:0] ix_high_q11;
  logic signed [GRAD_W+HIGH_W-1:0] iy_high_q11;
  logic signed [2*SPLIT+1:0] lambda_rounded;
  logic signed [SPLIT+HIGH_W+1:0] lambda_middle;
  logic signed [2*HIGH_W:0] lambda_high_q11;
  fields_t average_q11;
  fields_t old_q11;

  always_ff @(posedge clk) begin
    u_rounded <= ix_low + (GRAD_W + SPLIT + 1)'(2 ** (FLOW_ROUND - 1));
    v_rounded <= iy_low + (GRAD_W + SPLIT + 1)'(2 ** (FLOW_ROUND - 1));
    ix_high_q11 <= ix_high;
    iy_high_q11 <= iy_high;
    lambda_rounded <= lambda_low_low + (2 * SPLIT + 2)'(2 ** (XI_ROUND - 1));
    lambda_middle <= (SPLIT + HIGH_W + 2)'(lambda_low_high) + (SPLIT + HIGH_W + 2)'(lambda_high_low);
    lambda_high_q11 <= lambda_high_high;
    average_q11 <= average_q10;
    old_q11 <= old_q10;
  end

  // Align the corrections
  localparam int unsigned CORR_W = Q_W + 3;
  logic signed [CORR_W-1:0] u_correction;
  logic signed [CORR_W-1:0] v_correction;
  logic signed [SPLIT+HIGH_W+2:0] lambda_sum;
  logic signed [2*HIGH_W:0] lambda_high_q12;
  fields_t average_q12;
  fields_t old_q12;

  always_ff @(posedge clk) begin
    u_correction <= (CORR_W'(ix_high_q11) <<< (SPLIT - FLOW_ROUND)) + CORR_W'(u_rounded >>> FLOW_ROUND);
    v_correction <= (CORR_W'(iy_high_q11) <<< (SPLIT - FLOW_ROUND)) + CORR_W'(v_rounded >>> FLOW_ROUND);
    lambda_sum <= (SPLIT + HIGH_W + 3)'(lambda_middle) + (SPLIT + HIGH_W + 3)'(lambda_rounded >>> SPLIT);
    lambda_high_q12 <= lambda_high_q11;
    average_q12 <= average_q11;
    old_q12 <= old_q11;
  end

  // Apply the flow corrections
  localparam int unsigned XI_SHIFT = XI_ROUND - SPLIT;
  localparam int unsigned XCORR_W = CORR_W + 2;
  logic signed [CORR_W:0] u_difference;
  logic signed [CORR_W:0] v_difference;
  fields_t smooth_q13;
  logic signed [XCORR_W-1:0] x_correction;
  fields_t average_q13;
  fields_t old_q13;

  assign u_difference = (CORR_W + 1)'(average_q12[FIELD_U]) - (CORR_W + 1)'(u_correction);
  assign v_difference = (CORR_W + 1)'(average_q12[FIELD_V]) - (CORR_W + 1)'(v_correction);

  always_ff @(posedge clk) begin
    smooth_q13[FIELD_U] <= sat16(48'(u_difference));
    smooth_q13[FIELD_V] <= sat16(48'(v_difference));
    smooth_q13[FIELD_X] <= '0;
    x_correction <= (XCORR_W'(lambda_high_q12) <<< (SPLIT + SPLIT - XI_ROUND)) +
        XCORR_W'(lambda_sum >>> XI_SHIFT);
    average_q13 <= average_q12;
    old_q13 <= old_q12;
  end

  // Apply the xi correction
  logic signed [XCORR_W:0] x_difference;
  fields_t smooth_q14;
  fields_t old_q14;

  assign x_difference = (XCORR_W + 1)'(average_q13[FIELD_X]) - (XCORR_W + 1)'(x_correction);

  always_ff @(posedge clk) begin
    smooth_q14[FIELD_U] <= smooth_q13[FIELD_U];
    smooth_q14[FIELD_V] <= smooth_q13[FIELD_V];
    smooth_q14[FIELD_X] <= sat16(48'(x_difference));
    old_q14 <= old_q13;
  end

  // Take the step from the old value
  logic signed [FLOW_W:0] step_q15[FIELDS];
  fields_t smooth_q15;
  fields_t old_q15;

  always_ff @(posedge clk) begin
    for (int f = 0; f < FIELDS; f++) begin
      step_q15[f] <= (FLOW_W + 1)'(smooth_q14[f]) - (FLOW_W + 1)'(old_q14[f]);
    end
    smooth_q15 <= smooth_q14;
    old_q15 <= old_q14;
  end

  // Scale the step by omega minus one
  logic signed [FLOW_W+2:0] extra_q16[FIELDS];
  fields_t smooth_q16;
  fields_t old_q16;

  always_ff @(posedge clk) begin
    for (int f = 0; f < FIELDS; f++) begin
      extra_q16[f] <= (omega[1] ? ((FLOW_W + 3)'(step_q15[f]) <<< 1) : '0) +
          (omega[0] ? (FLOW_W + 3)'(step_q15[f]) : '0);
    end
    smooth_q16 <= smooth_q15;
    old_q16 <= old_q15;
  end

  // Over-relax and saturate
  logic signed [FLOW_W+2:0] relaxed[FIELDS];
  fields_t new_fields;
  logic [FIELDS-1:0] field_saturated;

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      relaxed[f] = (FLOW_W + 3)'(smooth_q16[f]) + (extra_q16[f] >>> 2);
      new_fields[f] = sat16(48'(relaxed[f]));
      field_saturated[f] = (FLOW_W + 3)'(new_fields[f]) != relaxed[f];
    end
  end

  always_ff @(posedge clk) begin
    out_new <= to_flow(new_fields);
    out_old <= to_flow(old_q16);
    out_saturated <= |field_saturated;
  end

endmodule
