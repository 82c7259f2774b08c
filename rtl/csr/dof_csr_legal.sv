// Job legality check

module dof_csr_legal
  import dof_pkg::*;
(
    input  job_t    job,
    input  params_t par,
    output logic    illegal
);

  // Mark the fields the rules leave unread
  logic unused_fields;
  assign unused_fields = ^{job, par};

  // Apply the rules in turn
  always_comb begin
    logic [  DIM_W:0] row_bytes;
    logic [DIM_W+2:0] flow_row_bytes;
    logic [DIM_W-3:0] mask_row_bytes;
    row_bytes = par.depth12 ? {par.width, 1'b0} : {1'b0, par.width};
    flow_row_bytes = {par.width, 3'b000};
    mask_row_bytes = par.width[DIM_W-1:3] + (DIM_W - 3)'(par.width[2:0] != 3'd0);
    illegal = 1'b0;
    if (par.width < DIM_W'(FRAME_MIN) || par.width > DIM_W'(FRAME_MAX) ||
        par.height < DIM_W'(FRAME_MIN) || par.height > DIM_W'(FRAME_MAX)) begin
      illegal = 1'b1;
    end
    if (par.levels == 2'd0 || par.passes_l0 == 4'd0 ||
        (par.levels >= 2'd2 && par.passes_l1 == 4'd0) ||
        (par.levels == 2'd3 && par.passes_l2 == 4'd0)) begin
      illegal = 1'b1;
    end
    if (par.frame_stride < STRIDE_W'(row_bytes)) begin
      illegal = 1'b1;
    end
    if (job.mask_en && par.mask_stride < STRIDE_W'(mask_row_bytes)) begin
      illegal = 1'b1;
    end
    if (par.flow_stride[3:0] != 4'd0 || par.flow_stride < STRIDE_W'(flow_row_bytes)) begin
      illegal = 1'b1;
    end
    if (job.out_base[3:0] != 4'd0 ||
        (job.stats_en && job.stats_base[3:0] != 4'd0) ||
        (job.prior_en && job.prior_base[3:0] != 4'd0)) begin
      illegal = 1'b1;
    end
    if (par.alpha_sq == '0 || par.shift_s > 4'd12 || par.shift_t > 4'd12) begin
      illegal = 1'b1;
    end
    if (job.fb_en && !job.prior_en) begin
      illegal = 1'b1;
    end
  end

endmodule
