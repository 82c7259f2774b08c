// Camera context proof harness

module dof_csr_ctx_formal
  import dof_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input queued_job_t                  queued,
    input logic        [     DIM_W-1:0] resolve_width,
    input logic        [     DIM_W-1:0] resolve_height,
    input logic        [  STRIDE_W-1:0] resolve_flow_stride,
    input logic                         update,
    input logic        [  CAMERA_W-1:0] update_camera,
    input logic                         update_valid,
    input logic        [     TAG_W-1:0] update_tag,
    input logic        [AXI_ADDR_W-1:0] update_base,
    input logic        [     DIM_W-1:0] update_width,
    input logic        [     DIM_W-1:0] update_height,
    input logic        [  STRIDE_W-1:0] update_flow_stride,
    input logic        [   CAMERAS-1:0] invalidate,
    input logic        [  CAMERA_W-1:0] read_camera,
    input logic        [           2:0] read_index
);

  // Start in reset
  logic reset_seen;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) reset_seen || !rst_n);

  logic checking;
  assign checking = reset_seen && rst_n;

  job_t resolved;
  logic miss;
  logic [31:0] read_data;
  context_t [CAMERAS-1:0] contexts;

  dof_csr_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .queued             (queued),
      .resolve_width      (resolve_width),
      .resolve_height     (resolve_height),
      .resolve_flow_stride(resolve_flow_stride),
      .resolved           (resolved),
      .miss               (miss),
      .update             (update),
      .update_camera      (update_camera),
      .update_valid       (update_valid),
      .update_tag         (update_tag),
      .update_base        (update_base),
      .update_width       (update_width),
      .update_height      (update_height),
      .update_flow_stride (update_flow_stride),
      .invalidate         (invalidate),
      .read_camera        (read_camera),
      .read_index         (read_index),
      .read_data          (read_data),
      .contexts           (contexts)
  );

  // Keep the contexts as the rules leave them
  // An update writes every field and counts, and an invalidation in the same cycle then clears
  // the valid bit, so the invalidation wins.
  context_t [CAMERAS-1:0] expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
    end else begin
      for (int camera = 0; camera < CAMERAS; camera++) begin
        if (update && update_camera == CAMERA_W'(camera)) begin
          expected[camera].valid       <= update_valid && !invalidate[camera];
          expected[camera].tag         <= update_tag;
          expected[camera].updates     <= expected[camera].updates + 1'b1;
          expected[camera].base        <= update_base;
          expected[camera].width       <= update_width;
          expected[camera].height      <= update_height;
          expected[camera].flow_stride <= update_flow_stride;
        end else if (invalidate[camera]) begin
          expected[camera].valid <= 1'b0;
        end
      end
    end
  end

  // Hold the previous cycle's requests and contexts
  logic last_checking;
  logic last_update;
  logic [CAMERA_W-1:0] last_update_camera;
  logic last_update_valid;
  logic [AXI_ADDR_W-1:0] last_update_base;
  logic [TAG_W-1:0] last_update_tag;
  logic [CAMERAS-1:0] last_invalidate;
  context_t [CAMERAS-1:0] last_contexts;

  always_ff @(posedge clk) begin
    last_checking      <= checking;
    last_update        <= update;
    last_update_camera <= update_camera;
    last_update_valid  <= update_valid;
    last_update_base   <= update_base;
    last_update_tag    <= update_tag;
    last_invalidate    <= invalidate;
    last_contexts      <= contexts;
  end

  // Resolve a queued job as the rules say
  context_t sampled;
  logic from_address;
  logic from_context;
  logic hit;
  job_t expected_job;

  assign sampled = expected[queued.camera];
  assign from_address = queued.prior_src == PRIOR_ADDRESS;
  assign from_context = queued.prior_src == PRIOR_CONTEXT;
  assign hit = sampled.valid && sampled.width == resolve_width &&
      sampled.height == resolve_height && sampled.flow_stride == resolve_flow_stride;

  always_comb begin
    expected_job = '0;
    expected_job.prev_base = queued.prev_base;
    expected_job.cur_base = queued.cur_base;
    expected_job.next_base = queued.next_base;
    expected_job.mask_base = queued.mask_base;
    expected_job.out_base = queued.out_base;
    expected_job.stats_base = queued.stats_base;
    expected_job.tag = queued.tag;
    expected_job.mask_en = queued.mask_en;
    expected_job.stats_en = queued.stats_en;
    expected_job.fb_en = queued.fb_en;
    expected_job.prior_en = from_address || (from_context && hit);
    expected_job.prior_base = from_context ? sampled.base : queued.prior_base;
    expected_job.source_word[1:0] = queued.camera;
    expected_job.source_word[5:4] = from_address ? 2'd1 : from_context && hit ? 2'd2 : 2'd0;
    expected_job.source_word[8] = from_context && !hit;
    expected_job.source_word[31:16] = from_context && hit ? sampled.tag : '0;
  end

  // Check each context
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_camera
    logic updated;
    logic invalidated;
    assign updated = last_update && last_update_camera == CAMERA_W'(camera);
    assign invalidated = last_invalidate[camera];

    // Change only at an update, an invalidation or a reset
    assert property (@(posedge clk) !checking || !last_checking || updated || invalidated ||
                     contexts[camera] == last_contexts[camera]);
    assert property (@(posedge clk) !checking || !last_checking || updated ||
                     (contexts[camera].tag == last_contexts[camera].tag &&
                      contexts[camera].updates == last_contexts[camera].updates &&
                      contexts[camera].base == last_contexts[camera].base &&
                      contexts[camera].width == last_contexts[camera].width &&
                      contexts[camera].height == last_contexts[camera].height &&
                      contexts[camera].flow_stride == last_contexts[camera].flow_stride));
    assert property (@(posedge clk) !checking || !last_checking || updated ||
                     !contexts[camera].valid || last_contexts[camera].valid);

    // Let an invalidation win over an update of the same cycle
    assert property (@(posedge clk) !checking || !last_checking || !invalidated ||
                     !contexts[camera].valid);
    assert property (@(posedge clk) !checking || !last_checking || !updated ||
                     (contexts[camera].valid == (last_update_valid && !invalidated) &&
                      contexts[camera].base == last_update_base &&
                      contexts[camera].tag == last_update_tag &&
                      contexts[camera].updates == last_contexts[camera].updates + 1'b1));

    // Clear every field at reset
    assert property (@(posedge clk) !checking || last_checking || contexts[camera] == '0);

    // Follow the rules
    assert property (@(posedge clk) !checking || contexts[camera] == expected[camera]);
  end

  // Resolve from the last update or invalidation before this cycle
  // The prior base of a job that resolves no prior is free.
  assert property (@(posedge clk) !checking || miss == (from_context && !hit));
  assert property (@(posedge clk) !checking || resolved.prior_en == expected_job.prior_en);
  assert property (@(posedge clk) !checking || !expected_job.prior_en ||
                   resolved.prior_base == expected_job.prior_base);
  assert property (@(posedge clk) !checking || resolved.source_word == expected_job.source_word);
  assert property (@(posedge clk) !checking ||
                   {resolved.prev_base, resolved.cur_base, resolved.next_base, resolved.mask_base,
                    resolved.out_base, resolved.stats_base, resolved.tag, resolved.mask_en,
                    resolved.stats_en, resolved.fb_en} ==
                   {expected_job.prev_base, expected_job.cur_base, expected_job.next_base,
                    expected_job.mask_base, expected_job.out_base, expected_job.stats_base,
                    expected_job.tag, expected_job.mask_en, expected_job.stats_en,
                    expected_job.fb_en});

endmodule
