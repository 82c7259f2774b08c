// Job legality check

module dof_csr_legal
  import dof_pkg::*;
(
    input logic clk,

    input  job_t    job,
    input  params_t par,
    output logic    illegal
);

  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = AXI_ADDR_W + 1 - LOW_W;
  localparam int unsigned PRODUCT_LOW_W = 16 + DIM_W;
  localparam int unsigned PRODUCT_HIGH_W = STRIDE_W - 16 + DIM_W;
  localparam int unsigned PARTIAL_W = PRODUCT_LOW_W + 1;
  localparam int unsigned EXTENT_W = STRIDE_W + DIM_W + 1;

  // Stage 1
  logic                      rule_illegal;
  logic [         DIM_W-1:0] height_less;

  // Stages 2 to 4
  logic [ PRODUCT_LOW_W-1:0] product_low;
  logic [PRODUCT_HIGH_W-1:0] product_high;
  logic [     PARTIAL_W-1:0] partial;
  logic [      EXTENT_W-1:0] extent;

  // Stages 5 and 6
  logic [         LOW_W-1:0] out_end_low;
  logic [         LOW_W-1:0] prior_end_low;
  logic                      out_carry;
  logic                      prior_carry;
  logic [        HIGH_W-1:0] out_end_high;
  logic [        HIGH_W-1:0] prior_end_high;
  logic                      out_end_low_zero;
  logic                      prior_end_low_zero;
  logic                      prior_below_out_low;
  logic                      out_below_prior_low;

  // Stages 7 and 8
  logic                      out_past_top;
  logic                      prior_past_top;
  logic                      prior_below_out;
  logic                      out_below_prior;

  // Mark the fields the rules leave unread
  logic                      unused_fields;
  assign unused_fields = ^{job, par};

  // Apply the field rules
  always_ff @(posedge clk) begin
    logic [  DIM_W:0] row_bytes;
    logic [DIM_W+2:0] flow_row_bytes;
    logic [DIM_W-3:0] mask_row_bytes;
    logic             source_none;
    row_bytes = par.depth12 ? {par.width, 1'b0} : {1'b0, par.width};
    flow_row_bytes = {par.width, 3'b000};
    mask_row_bytes = par.width[DIM_W-1:3] + (DIM_W - 3)'(par.width[2:0] != 3'd0);
    source_none = job.source_word[5:4] == 2'(PRIOR_NONE) && !job.source_word[8];
    rule_illegal <= 1'b0;
    if (par.width < DIM_W'(FRAME_MIN) || par.width > DIM_W'(FRAME_MAX) ||
        par.height < DIM_W'(FRAME_MIN) || par.height > DIM_W'(FRAME_MAX)) begin
      rule_illegal <= 1'b1;
    end
    if (par.levels == 2'd0 || par.passes_l0 == 4'd0 ||
        (par.levels >= 2'd2 && par.passes_l1 == 4'd0) ||
        (par.levels == 2'd3 && par.passes_l2 == 4'd0)) begin
      rule_illegal <= 1'b1;
    end
    if (par.frame_stride < STRIDE_W'(row_bytes)) begin
      rule_illegal <= 1'b1;
    end
    if (job.mask_en && par.mask_stride < STRIDE_W'(mask_row_bytes)) begin
      rule_illegal <= 1'b1;
    end
    if (par.flow_stride[3:0] != 4'd0 || par.flow_stride < STRIDE_W'(flow_row_bytes)) begin
      rule_illegal <= 1'b1;
    end
    if (job.out_base[3:0] != 4'd0 ||
        (job.stats_en && job.stats_base[3:0] != 4'd0) ||
        (job.prior_en && job.prior_base[3:0] != 4'd0)) begin
      rule_illegal <= 1'b1;
    end
    if (par.alpha_sq == '0 || par.shift_s > 4'd12 || par.shift_t > 4'd12) begin
      rule_illegal <= 1'b1;
    end
    if (job.fb_en && source_none) begin
      rule_illegal <= 1'b1;
    end
    height_less <= par.height - DIM_W'(1);
  end

  // Form the region extent, flow_stride * (height - 1) + 8 * width
  // The stride is split at bit 16, so each product is one multiply of at most 16x16 bits.
  always_ff @(posedge clk) begin
    product_low <= par.flow_stride[15:0] * height_less;
    product_high <= par.flow_stride[STRIDE_W-1:16] * height_less;
    partial <= PARTIAL_W'(product_low) + PARTIAL_W'({par.width, 3'b000});
    extent <= {
      (EXTENT_W - 16)'(partial[PARTIAL_W-1:16]) + (EXTENT_W - 16)'(product_high), partial[15:0]
    };
  end

  // Add the bases, low words first
  always_ff @(posedge clk) begin
    {out_carry, out_end_low} <= {1'b0, job.out_base[LOW_W-1:0]} + {1'b0, extent[LOW_W-1:0]};
    {prior_carry, prior_end_low} <= {1'b0, job.prior_base[LOW_W-1:0]} + {1'b0, extent[LOW_W-1:0]};
    out_end_high <= HIGH_W'(job.out_base[AXI_ADDR_W-1:LOW_W]) +
        HIGH_W'(extent[EXTENT_W-1:LOW_W]) + HIGH_W'(out_carry);
    prior_end_high <= HIGH_W'(job.prior_base[AXI_ADDR_W-1:LOW_W]) +
        HIGH_W'(extent[EXTENT_W-1:LOW_W]) + HIGH_W'(prior_carry);
    out_end_low_zero <= out_end_low == '0;
    prior_end_low_zero <= prior_end_low == '0;
    prior_below_out_low <= job.prior_base[LOW_W-1:0] < out_end_low;
    out_below_prior_low <= job.out_base[LOW_W-1:0] < prior_end_low;
  end

  // Compare the high words
  always_ff @(posedge clk) begin
    logic [HIGH_W-1:0] out_base_high;
    logic [HIGH_W-1:0] prior_base_high;
    out_base_high   = HIGH_W'(job.out_base[AXI_ADDR_W-1:LOW_W]);
    prior_base_high = HIGH_W'(job.prior_base[AXI_ADDR_W-1:LOW_W]);
    out_past_top <= out_end_high[HIGH_W-1] && (out_end_high[HIGH_W-2:0] != '0 || !out_end_low_zero);
    prior_past_top <= prior_end_high[HIGH_W-1] &&
        (prior_end_high[HIGH_W-2:0] != '0 || !prior_end_low_zero);
    prior_below_out <= prior_base_high < out_end_high ||
        (prior_base_high == out_end_high && prior_below_out_low);
    out_below_prior <= out_base_high < prior_end_high ||
        (out_base_high == prior_end_high && out_below_prior_low);
  end

  // Decide
  always_ff @(posedge clk) begin
    illegal <= rule_illegal || out_past_top ||
        (job.prior_en && (prior_past_top || (prior_below_out && out_below_prior)));
  end

endmodule
