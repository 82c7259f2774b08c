// Camera contexts

module dof_csr_ctx
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Resolution of a job's prior
    input  queued_job_t                queued,
    input  logic        [   DIM_W-1:0] resolve_width,
    input  logic        [   DIM_W-1:0] resolve_height,
    input  logic        [STRIDE_W-1:0] resolve_flow_stride,
    output job_t                       resolved,
    output logic                       miss,

    // Update at a job's completion
    input logic                  update,
    input logic [  CAMERA_W-1:0] update_camera,
    input logic                  update_valid,
    input logic [     TAG_W-1:0] update_tag,
    input logic [AXI_ADDR_W-1:0] update_base,
    input logic [     DIM_W-1:0] update_width,
    input logic [     DIM_W-1:0] update_height,
    input logic [  STRIDE_W-1:0] update_flow_stride,

    // Invalidation by register write
    input logic [CAMERAS-1:0] invalidate,

    // Register read
    input  logic [CAMERA_W-1:0] read_camera,
    input  logic [         2:0] read_index,
    output logic [        31:0] read_data,

    output context_t [CAMERAS-1:0] contexts
);

  localparam logic [2:0] R_STATE = CTX_STATE[4:2];
  localparam logic [2:0] R_UPDATES = CTX_UPDATES[4:2];
  localparam logic [2:0] R_BASE_LO = CTX_BASE_LO[4:2];
  localparam logic [2:0] R_BASE_HI = CTX_BASE_HI[4:2];
  localparam logic [2:0] R_SIZE = CTX_SIZE[4:2];
  localparam logic [2:0] R_FLOW_STRIDE = CTX_FLOW_STRIDE[4:2];

  logic       hit;
  logic       from_context;
  prior_src_e source;

  // Ignore the fields that dof_csr reads itself
  logic       unused_fields;
  assign unused_fields = ^{queued.pset, queued.ctx_update};

  context_t shown;

  // Match the job's geometry
  assign hit = contexts[queued.camera].valid &&
      contexts[queued.camera].width == resolve_width &&
      contexts[queued.camera].height == resolve_height &&
      contexts[queued.camera].flow_stride == resolve_flow_stride;
  assign from_context = queued.prior_src == PRIOR_CONTEXT && hit;
  assign miss = queued.prior_src == PRIOR_CONTEXT && !hit;
  assign source = from_context ? PRIOR_CONTEXT :
      (queued.prior_src == PRIOR_ADDRESS) ? PRIOR_ADDRESS : PRIOR_NONE;

  // Resolve the prior
  // A miss keeps the queued prior base, so the job is seen exactly as one with source none.
  always_comb begin
    resolved.prev_base = queued.prev_base;
    resolved.cur_base = queued.cur_base;
    resolved.next_base = queued.next_base;
    resolved.prior_base = from_context ? contexts[queued.camera].base : queued.prior_base;
    resolved.mask_base = queued.mask_base;
    resolved.out_base = queued.out_base;
    resolved.stats_base = queued.stats_base;
    resolved.tag = queued.tag;
    resolved.prior_en = source != PRIOR_NONE;
    resolved.mask_en = queued.mask_en;
    resolved.stats_en = queued.stats_en;
    resolved.fb_en = queued.fb_en;
    resolved.source_word = {
      from_context ? contexts[queued.camera].tag : 16'd0,
      7'd0,
      miss,
      2'd0,
      source,
      2'd0,
      2'(queued.camera)
    };
  end

  // Update and invalidate
  // An invalidation in the completion cycle still takes the update's fields but leaves the
  // context invalid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contexts <= '0;
    end else begin
      for (int camera = 0; camera < CAMERAS; camera++) begin
        if (update && update_camera == CAMERA_W'(camera)) begin
          contexts[camera].tag <= update_tag;
          contexts[camera].updates <= contexts[camera].updates + CTX_COUNT_W'(1);
          contexts[camera].base <= update_base;
          contexts[camera].width <= update_width;
          contexts[camera].height <= update_height;
          contexts[camera].flow_stride <= update_flow_stride;
          contexts[camera].valid <= update_valid && !invalidate[camera];
        end else if (invalidate[camera]) begin
          contexts[camera].valid <= 1'b0;
        end
      end
    end
  end

  // Read registers
  assign shown = contexts[read_camera];

  always_comb begin
    case (read_index)
      R_STATE: read_data = {shown.tag, 15'd0, shown.valid};
      R_UPDATES: read_data = 32'(shown.updates);
      R_BASE_LO: read_data = shown.base[31:0];
      R_BASE_HI: read_data = 32'(shown.base[AXI_ADDR_W-1:32]);
      R_SIZE: read_data = {3'd0, shown.height, 3'd0, shown.width};
      R_FLOW_STRIDE: read_data = 32'(shown.flow_stride);
      default: read_data = '0;
    endcase
  end

endmodule
