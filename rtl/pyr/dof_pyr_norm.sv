// Pyramid sample normalization

module dof_pyr_norm
  import dof_pkg::*;
#(
    localparam int unsigned VSUM_W   = SAMPLE_W + 8,
    localparam int unsigned WEIGHT_W = 9
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input logic [  VSUM_W-1:0] in_sum,
    input logic [  VSUM_W-1:0] in_sum_ok,
    input logic [WEIGHT_W-1:0] in_weight_ok,

    output logic [SAMPLE_W-1:0] out_sample,
    output logic                out_bad
);

  localparam int unsigned RCP_W = 18;
  localparam int unsigned PART_W = RCP_W / 2;
  localparam int unsigned PRODUCT_W = VSUM_W + PART_W;
  localparam int unsigned TOTAL_W = PRODUCT_W;
  localparam logic [WEIGHT_W-1:0] HALF_WEIGHT = WEIGHT_W'(128);

  logic [RCP_W-1:0] rcp;

  logic stage1_valid_q;
  logic [VSUM_W-1:0] sum_q;
  logic [VSUM_W-1:0] sum_ok_q;
  logic enough_q;

  logic stage2_valid_q;
  logic [SAMPLE_W-1:0] plain_q;
  logic [PRODUCT_W-1:0] high_q;
  logic [PRODUCT_W-1:0] low_q;
  logic enough2_q;

  logic [TOTAL_W-1:0] total;

  // Look up the reciprocal of the valid weight
  dof_pyr_rcp_rom u_rcp (
      .clk   (clk),
      .weight(in_weight_ok),
      .rcp   (rcp)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_q    <= in_sum;
      sum_ok_q <= in_sum_ok;
      enough_q <= in_weight_ok >= HALF_WEIGHT;
    end
  end

  // Multiply by the two halves of the reciprocal
  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      plain_q <= SAMPLE_W'((sum_q + VSUM_W'(128)) >> 8);
      high_q <= PRODUCT_W'(sum_ok_q) * PRODUCT_W'(rcp[RCP_W-1:PART_W]);
      low_q <= PRODUCT_W'(sum_ok_q) * PRODUCT_W'(rcp[PART_W-1:0]);
      enough2_q <= enough_q;
    end
  end

  // Round and pick the filled or the plain sample
  // The low nine bits of the low product cannot carry into bit 24, so they are left out of the
  // add. The filled sample never exceeds 4095.
  assign total = high_q + (low_q >> PART_W) + TOTAL_W'(1 << (23 - PART_W));

  logic unused_total;
  assign unused_total = ^{total[TOTAL_W-1:24-PART_W+SAMPLE_W], total[24-PART_W-1:0]};

  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      out_sample <= enough2_q ? total[24-PART_W+:SAMPLE_W] : plain_q;
      out_bad <= !enough2_q;
    end
  end

endmodule
