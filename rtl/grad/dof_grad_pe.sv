// Gradient and reciprocal datapath of one pixel

module dof_grad_pe
  import dof_pkg::*;
#(
    localparam int unsigned ASUM_W = SAMPLE_W + 2,
    localparam int unsigned DT_W   = SAMPLE_W + 1
) (
    input logic clk,

    // 3x3 neighbourhood, index [row][col] with 0 the upper or left neighbour
    input logic        [2:0][2:0][ASUM_W-1:0] asum,
    input logic signed [2:0][2:0][  DT_W-1:0] dt,
    input logic                               any_bad,
    input pix_flags_t                         centre_flags,
    input flow_t                              prop,

    // Coefficients from the shadow registers
    input logic signed [     7:0] k0,
    input logic signed [     7:0] k1,
    input logic        [     3:0] shift_s,
    input logic        [     3:0] shift_t,
    input logic        [SQ_W-1:0] alpha_sq,
    input logic        [SQ_W-1:0] lambda_sq,

    output grad_t g,
    output flow_t g_prop
);

  localparam int unsigned LATENCY = 15;
  localparam int unsigned DX_W = ASUM_W + 1;
  localparam int unsigned RAW_W = 40;
  localparam int unsigned D_W = 30;
  localparam logic signed [RAW_W-1:0] GRAD_MAX = RAW_W'(16383);
  localparam logic signed [RAW_W-1:0] GRAD_MIN = -RAW_W'(16383) - RAW_W'(1);

  // Signed clamp to the 15-bit gradient range
  function automatic logic signed [GRAD_W-1:0] sat15(input logic signed [RAW_W-1:0] value);
    if (value > GRAD_MAX) begin
      return GRAD_W'(16383);
    end
    if (value < GRAD_MIN) begin
      return GRAD_W'(-16384);
    end
    return value[GRAD_W-1:0];
  endfunction

  // Round half up and shift right arithmetically
  function automatic logic signed [RAW_W-1:0] round_shift(input logic signed [RAW_W-1:0] value,
                                                          input logic [3:0] shift);
    logic signed [RAW_W-1:0] bias;
    bias = (shift == 4'd0) ? '0 : (RAW_W'(1) <<< (shift - 4'd1));
    return (value + bias) >>> shift;
  endfunction

  // Side information delayed to the output
  logic [LATENCY-1:0] w_pipe;
  pix_flags_t [LATENCY-1:0] flags_pipe;
  flow_t [LATENCY-1:0] prop_pipe;

  always_ff @(posedge clk) begin
    w_pipe <= {w_pipe[LATENCY-2:0], !any_bad};
    flags_pipe <= {flags_pipe[LATENCY-2:0], centre_flags};
    prop_pipe <= {prop_pipe[LATENCY-2:0], prop};
  end

  // Stage 1: spatial differences and weighted temporal differences
  logic signed [DX_W-1:0] s1_dx[3];
  logic signed [DX_W-1:0] s1_dy[3];
  logic signed [DT_W+8:0] s1_dtw[3][3];
  logic signed [7:0] s1_k0;
  logic signed [7:0] s1_k1;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      s1_dx[i] <= $signed({1'b0, asum[i][2]}) - $signed({1'b0, asum[i][0]});
      s1_dy[i] <= $signed({1'b0, asum[2][i]}) - $signed({1'b0, asum[0][i]});
      for (int j = 0; j < 3; j++) begin
        s1_dtw[i][j] <= (DT_W + 9)'($signed(dt[i][j])) * (DT_W + 9)'((i == 1) ? k0 : k1);
      end
    end
    s1_k0 <= k0;
    s1_k1 <= k1;
  end

  // Stage 2: weighted spatial differences and vertical temporal sums
  logic signed [DX_W+8:0] s2_dxw[3];
  logic signed [DX_W+8:0] s2_dyw[3];
  logic signed [DT_W+10:0] s2_tv[3];
  logic signed [7:0] s2_k0;
  logic signed [7:0] s2_k1;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      s2_dxw[i] <= (DX_W + 9)'(s1_dx[i]) * (DX_W + 9)'((i == 1) ? s1_k0 : s1_k1);
      s2_dyw[i] <= (DX_W + 9)'(s1_dy[i]) * (DX_W + 9)'((i == 1) ? s1_k0 : s1_k1);
      s2_tv[i] <= (DT_W + 11)'(s1_dtw[0][i]) + (DT_W + 11)'(s1_dtw[1][i])
          + (DT_W + 11)'(s1_dtw[2][i]);
    end
    s2_k0 <= s1_k0;
    s2_k1 <= s1_k1;
  end

  // Stage 3: raw spatial gradients and horizontal temporal weights
  logic signed [RAW_W-1:0] s3_ix_raw;
  logic signed [RAW_W-1:0] s3_iy_raw;
  logic signed [DT_W+19:0] s3_tw[3];

  always_ff @(posedge clk) begin
    s3_ix_raw <= RAW_W'(s2_dxw[0]) + RAW_W'(s2_dxw[1]) + RAW_W'(s2_dxw[2]);
    s3_iy_raw <= RAW_W'(s2_dyw[0]) + RAW_W'(s2_dyw[1]) + RAW_W'(s2_dyw[2]);
    for (int j = 0; j < 3; j++) begin
      s3_tw[j] <= (DT_W + 20)'(s2_tv[j]) * (DT_W + 20)'((j == 1) ? s2_k0 : s2_k1);
    end
  end

  // Stage 4: round the spatial gradients and sum the temporal one
  logic signed [GRAD_W-1:0] s4_ix;
  logic signed [GRAD_W-1:0] s4_iy;
  logic signed [ RAW_W-1:0] s4_it_raw;

  always_ff @(posedge clk) begin
    s4_ix <= sat15(round_shift(s3_ix_raw, shift_s));
    s4_iy <= sat15(round_shift(s3_iy_raw, shift_s));
    s4_it_raw <= RAW_W'(s3_tw[0]) + RAW_W'(s3_tw[1]) + RAW_W'(s3_tw[2]);
  end

  // Stage 5: temporal gradient, linearization products and squares
  logic signed [GRAD_W-1:0] s5_ix;
  logic signed [GRAD_W-1:0] s5_iy;
  logic signed [GRAD_W-1:0] s5_it;
  logic signed [31:0] s5_ix_up;
  logic signed [31:0] s5_iy_vp;
  logic [29:0] s5_ix_sq;
  logic [29:0] s5_iy_sq;
  flow_t prop_s4;

  assign prop_s4 = prop_pipe[3];

  always_ff @(posedge clk) begin
    s5_ix <= s4_ix;
    s5_iy <= s4_iy;
    s5_it <= sat15(round_shift(s4_it_raw, shift_t));
    s5_ix_up <= s4_ix * prop_s4.u;
    s5_iy_vp <= s4_iy * prop_s4.v;
    s5_ix_sq <= 30'(s4_ix * s4_ix);
    s5_iy_sq <= 30'(s4_iy * s4_iy);
  end

  // Stage 6: sums
  logic signed [GRAD_W-1:0] s6_ix;
  logic signed [GRAD_W-1:0] s6_iy;
  logic signed [GRAD_W-1:0] s6_it;
  logic signed [RAW_W-1:0] s6_lin;
  logic [D_W-1:0] s6_da;
  logic [D_W-1:0] s6_db;

  always_ff @(posedge clk) begin
    s6_ix  <= s5_ix;
    s6_iy  <= s5_iy;
    s6_it  <= s5_it;
    s6_lin <= RAW_W'(s5_ix_up) + RAW_W'(s5_iy_vp);
    s6_da  <= D_W'(alpha_sq) + s5_ix_sq;
    s6_db  <= D_W'(lambda_sq) + s5_iy_sq;
  end

  // Stage 7: linearized temporal gradient and the denominator
  logic signed [GRAD_W-1:0] s7_ix;
  logic signed [GRAD_W-1:0] s7_iy;
  logic signed [GRAD_W-1:0] s7_itp;
  logic [D_W-1:0] s7_d;

  always_ff @(posedge clk) begin
    s7_ix  <= s6_ix;
    s7_iy  <= s6_iy;
    s7_itp <= sat15(RAW_W'(s6_it) - round_shift(s6_lin, 4'd8));
    s7_d   <= s6_da + s6_db;
  end

  // Stage 8: exponent of the denominator
  logic [  D_W-1:0] s8_d;
  logic [EXP_W-1:0] s8_e;
  logic [EXP_W-1:0] leading_one;

  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < D_W; bit_index++) begin
      if (s7_d[bit_index]) begin
        leading_one = EXP_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    s8_d <= s7_d;
    s8_e <= leading_one;
  end

  // Stage 9: normalized mantissa
  logic [15:0] s9_m;
  logic [EXP_W-1:0] s9_e;

  always_ff @(posedge clk) begin
    if (s8_e <= EXP_W'(15)) begin
      s9_m <= 16'(s8_d << (EXP_W'(15) - s8_e));
    end else begin
      s9_m <= 16'(s8_d >> (s8_e - EXP_W'(15)));
    end
    s9_e <= s8_e;
  end

  // Stage 10: seed lookup
  logic [15:0] s10_m;
  logic [EXP_W-1:0] s10_e;
  logic [15:0] s10_seed;

  dof_grad_seed_rom u_seed_rom (
      .clk  (clk),
      .index(s9_m[14:9]),
      .seed (s10_seed)
  );

  always_ff @(posedge clk) begin
    s10_m <= s9_m;
    s10_e <= s9_e;
  end

  // Stage 11: mantissa times seed
  logic [16:0] s11_t;
  logic [15:0] s11_seed;
  logic [EXP_W-1:0] s11_e;
  logic [31:0] mantissa_product;

  assign mantissa_product = s10_m * s10_seed;

  always_ff @(posedge clk) begin
    s11_t <= mantissa_product[31:15];
    s11_seed <= s10_seed;
    s11_e <= s10_e;
  end

  // Stage 12: Newton correction factor
  logic [17:0] s12_corr;
  logic [15:0] s12_seed;
  logic [EXP_W-1:0] s12_e;

  always_ff @(posedge clk) begin
    s12_corr <= 18'h20000 - 18'(s11_t);
    s12_seed <= s11_seed;
    s12_e <= s11_e;
  end

  // Stage 13: low partial product of the Newton step
  logic [31:0] s13_low;
  logic [1:0] s13_corr_high;
  logic [15:0] s13_seed;
  logic [EXP_W-1:0] s13_e;

  always_ff @(posedge clk) begin
    s13_low <= s12_seed * s12_corr[15:0];
    s13_corr_high <= s12_corr[17:16];
    s13_seed <= s12_seed;
    s13_e <= s12_e;
  end

  // Stage 14: full Newton product
  logic [33:0] s14_product;
  logic [EXP_W-1:0] s14_e;

  always_ff @(posedge clk) begin
    s14_product <= 34'(s13_low) + (s13_corr_high[0] ? (34'(s13_seed) << 16) : '0)
        + (s13_corr_high[1] ? (34'(s13_seed) << 17) : '0);
    s14_e <= s13_e;
  end

  // Stage 15: clamp the refined reciprocal
  logic [RECIP_W-1:0] s15_s1;
  logic [  EXP_W-1:0] s15_e;

  always_ff @(posedge clk) begin
    s15_s1 <= (s14_product[33:16] > 18'd65535) ? 16'hffff : s14_product[31:16];
    s15_e  <= s14_e;
  end

  // Gradient values delayed to the reciprocal
  logic [7:0][GRAD_W-1:0] ix_delay;
  logic [7:0][GRAD_W-1:0] iy_delay;
  logic [7:0][GRAD_W-1:0] itp_delay;

  always_ff @(posedge clk) begin
    ix_delay  <= {ix_delay[6:0], s7_ix};
    iy_delay  <= {iy_delay[6:0], s7_iy};
    itp_delay <= {itp_delay[6:0], s7_itp};
  end

  // Output word
  always_comb begin
    g.ix = ix_delay[7];
    g.iy = iy_delay[7];
    g.itp = itp_delay[7];
    g.s1 = s15_s1;
    g.e = s15_e;
    g.w = w_pipe[LATENCY-1];
    g.flags = flags_pipe[LATENCY-1];
  end

  assign g_prop = prop_pipe[LATENCY-1];

endmodule
