// Register port and job control checker

module dof_csr_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   irq,

    // Job control
    input logic                              start,
    input logic                              abort,
    input logic                              running,
    input logic                              complete_now,
    input logic [ $clog2(QUEUE_DEPTH+1)-1:0] queue_level,
    input logic [$clog2(ERRLOG_DEPTH+1)-1:0] log_count,

    // Event inputs
    input logic tile_valid,
    input logic tile_ready,
    input logic wdma_valid,
    input logic wdma_ready,
    input logic check_valid,
    input logic check_ready,
    input err_code_e check_code,

    // Prior resolution and contexts
    input logic                      queue_pop,
    input logic                      resolving,
    input queued_job_t               queued,
    input job_t                      job_out,
    input logic                      complete_illegal,
    input logic        [        6:0] complete_bits,
    input context_t    [CAMERAS-1:0] contexts,

    // Register writes and parameter sets
    input logic                                                 write_valid,
    input logic [AXIL_ADDR_W-1:2]                               write_addr,
    input logic [AXIL_DATA_W-1:0]                               write_data,
    input logic                                                 write_to_pset,
    input logic                                                 write_pset_busy,
    input logic [     PSET_W-1:0]                               write_set,
    input logic                                                 running_after,
    input logic [     PSET_W-1:0]                               run_pset,
    input logic [      PSETS-1:0][PAR_FB_CONF_CAP[6:2]:0][31:0] psets
);

  int writes_open;
  int reads_open;

  // Count open register transactions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Check reset outputs
  // The top level holds the ports low during reset. One reset edge must clear every response
  // and the interrupt, and leave the address and data channels ready for the first cycle after.
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("dof_csr: response or irq left high by reset");

  assert property (@(posedge clk) !rst_n |=> s_axil_awready && s_axil_wready && s_axil_arready)
  else $error("dof_csr: register port not ready after a reset edge");

  assert property (@(posedge clk) !rst_n |-> !tile_ready && !wdma_ready && !check_ready)
  else $error("dof_csr: event ready high in reset");

  // Check the manager side of the register port
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("dof_csr: AW dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("dof_csr: W dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("dof_csr: AR dropped or changed before ready");

  // Check the subordinate side of the register port
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("dof_csr: B dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("dof_csr: R dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) writes_open >= 0 && writes_open <= 1)
  else $error("dof_csr: %0d writes open", writes_open);

  assert property (@(posedge clk) disable iff (!rst_n) reads_open >= 0 && reads_open <= 1)
  else $error("dof_csr: %0d reads open", reads_open);

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open == 1)
  else $error("dof_csr: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open == 1)
  else $error("dof_csr: read response without a read");

  // Check queue and log bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_level) <= QUEUE_DEPTH)
  else $error("dof_csr: queue level %0d", queue_level);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(log_count) <= ERRLOG_DEPTH)
  else $error("dof_csr: log count %0d", log_count);

  // Check the job bus
  // An abort applied in the legality cycle of a legal job reaches the units together with its
  // start, so abort may be high with start, but only when it rose in that cycle.
  assert property (@(posedge clk) disable iff (!rst_n) start |-> running)
  else $error("dof_csr: start without a running job");

  assert property (@(posedge clk) disable iff (!rst_n) start && abort |-> $rose(abort))
  else $error("dof_csr: start of a job aborted before its legality cycle");

  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else $error("dof_csr: start longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) abort |-> running)
  else $error("dof_csr: abort without a running job");

  assert property (@(posedge clk) disable iff (!rst_n) abort && !complete_now |=> abort)
  else $error("dof_csr: abort dropped before completion");

  assert property (@(posedge clk) disable iff (!rst_n) complete_now |=> !running)
  else $error("dof_csr: job still running after completion");

  // Check producers of error events
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid && !tile_ready |=> tile_valid)
  else $error("dof_csr: tile event dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) wdma_valid && !wdma_ready |=> wdma_valid)
  else $error("dof_csr: wdma event dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) check_valid && !check_ready |=> check_valid)
  else $error("dof_csr: check event dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> check_code == ERR_CHECK_READ)
  else $error("dof_csr: check event with code %0d", check_code);

  // Check the legality timing
  // pop_history[n] holds the pop of n + 1 cycles ago.
  logic [10:0] pop_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_history <= '0;
    end else begin
      pop_history <= {pop_history[9:0], queue_pop};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) complete_illegal |-> pop_history[9])
  else $error("dof_csr: illegal job not completed ten cycles after its start");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> pop_history[10])
  else $error("dof_csr: job passed to the units other than eleven cycles after its start");

  // Check the parameter sets
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid && write_to_pset && running_after && write_set == run_pset |->
                   write_pset_busy)
  else $error("dof_csr: write to the running job's set %0d not refused", write_set);

  assert property (@(posedge clk) disable iff (!rst_n) write_valid && write_pset_busy |=> $stable(
      psets
  ))
  else $error("dof_csr: refused parameter write changed a set");

  // Follow each job from its resolution cycle, the cycle after its start cycle
  // The checks keep contexts of their own, written from the job's descriptor, its parameter set
  // and the applied register writes, so they never take the register unit's contexts as expected.
  // They look back through registered copies, not through $past in a generate loop, because the
  // simulator evaluated such properties with the signals of the loop's first instance.
  localparam int unsigned SIZE_INDEX = int'(PAR_FRAME_SIZE[6:2]);
  localparam int unsigned FLOW_INDEX = int'(PAR_FLOW_STRIDE[6:2]);

  logic                resolution;
  logic [ CAMERAS-1:0] invalidation;
  logic [   DIM_W-1:0] set_width;
  logic [   DIM_W-1:0] set_height;
  logic [STRIDE_W-1:0] set_flow_stride;

  assign resolution = pop_history[0];
  assign invalidation = (write_valid && {write_addr, 2'b00} == REG_CTX_INVALIDATE) ?
      write_data[CAMERAS-1:0] : '0;
  assign set_width = psets[queued.pset][SIZE_INDEX][DIM_W-1:0];
  assign set_height = psets[queued.pset][SIZE_INDEX][16+:DIM_W];
  assign set_flow_stride = psets[queued.pset][FLOW_INDEX][STRIDE_W-1:0];

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !running)
  else $error("dof_csr: job started before the previous one completed");

  assert property (@(posedge clk) disable iff (!rst_n) resolving == resolution)
  else $error("dof_csr: prior resolved other than in the cycle after the start cycle");

  assert property (@(posedge clk) disable iff (!rst_n) resolution |-> !complete_now)
  else $error("dof_csr: job completed in its resolution cycle");

  // Hold the running job's own fields
  logic                    job_known;
  logic                    job_update;
  logic     [CAMERA_W-1:0] job_camera;
  context_t                job_fields;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_known  <= 1'b0;
      job_update <= 1'b0;
    end else if (resolution) begin
      job_known  <= 1'b1;
      job_update <= queued.ctx_update;
    end
    if (resolution) begin
      job_camera <= queued.camera;
      job_fields <= '{
          valid: 1'b1,
          tag: queued.tag,
          updates: '0,
          base: queued.out_base,
          width: set_width,
          height: set_height,
          flow_stride: set_flow_stride
      };
    end
  end

  // Keep the contexts as completions and invalidations leave them
  // Both act at the end of their own cycle, and an invalidation meeting an update clears the
  // valid bit that the update would set.
  logic                   context_update;
  logic                   update_valid;
  context_t [CAMERAS-1:0] expected_contexts;

  assign context_update = complete_now && job_update;
  assign update_valid   = complete_bits[5:2] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_contexts <= '0;
    end else begin
      for (int camera = 0; camera < CAMERAS; camera++) begin
        if (context_update && job_camera == CAMERA_W'(camera)) begin
          expected_contexts[camera] <= job_fields;
          expected_contexts[camera].valid <= update_valid && !invalidation[camera];
          expected_contexts[camera].updates <= expected_contexts[camera].updates + 16'd1;
        end else if (invalidation[camera]) begin
          expected_contexts[camera].valid <= 1'b0;
        end
      end
    end
  end

  // Check that contexts change only at updates, invalidations and reset
  logic                   checked_cycle;
  logic     [CAMERAS-1:0] touched;
  logic     [CAMERAS-1:0] touched_before;
  logic                   changed_untouched;
  context_t [CAMERAS-1:0] contexts_before;

  always_comb begin
    changed_untouched = 1'b0;
    for (int camera = 0; camera < CAMERAS; camera++) begin
      touched[camera] = (context_update && job_camera == CAMERA_W'(camera)) || invalidation[camera];
      if (contexts[camera] != contexts_before[camera] && !touched_before[camera]) begin
        changed_untouched = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_cycle <= 1'b0;
    end else begin
      checked_cycle <= 1'b1;
    end
    contexts_before <= contexts;
    touched_before  <= touched;
  end

  assert property (@(posedge clk) disable iff (!rst_n) checked_cycle |-> !changed_untouched)
  else $error("dof_csr: a context changed without an update or invalidation");

  assert property (@(posedge clk) disable iff (!rst_n) contexts == expected_contexts)
  else $error("dof_csr: contexts differ from the completed jobs and invalidations");

  // Resolve the job against the expected contexts
  context_t        own_context;
  logic            geometry_match;
  logic            expect_context;
  logic            expect_miss;
  logic            expect_prior_en;
  logic     [39:0] expect_prior_base;
  logic     [31:0] expect_word;

  assign own_context = expected_contexts[queued.camera];
  assign geometry_match = own_context.width == set_width &&
      own_context.height == set_height && own_context.flow_stride == set_flow_stride;
  assign expect_context = queued.prior_src == PRIOR_CONTEXT && own_context.valid && geometry_match;
  assign expect_miss = queued.prior_src == PRIOR_CONTEXT && !expect_context;
  assign expect_prior_en = queued.prior_src == PRIOR_ADDRESS || expect_context;
  assign expect_prior_base = expect_context ? own_context.base : queued.prior_base;
  assign expect_word = {
    expect_context ? own_context.tag : 16'd0,
    7'd0,
    expect_miss,
    2'd0,
    expect_context ? 2'd2 : (queued.prior_src == PRIOR_ADDRESS) ? 2'd1 : 2'd0,
    2'd0,
    2'(queued.camera)
  };

  // Check the started job's prior until the next job resolves
  logic        held_prior_en;
  logic [39:0] held_prior_base;
  logic [31:0] held_word;

  always_ff @(posedge clk) begin
    if (resolution) begin
      held_prior_en   <= expect_prior_en;
      held_prior_base <= expect_prior_base;
      held_word       <= expect_word;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) job_known |->
                   job_out.prior_en == held_prior_en &&
                   (!held_prior_en || job_out.prior_base == held_prior_base))
  else
    $error(
        "dof_csr: job prior %0d %010h differs from its camera's context",
        job_out.prior_en,
        job_out.prior_base
    );

  assert property (@(posedge clk) disable iff (!rst_n) job_known |-> job_out.source_word == held_word)
  else $error("dof_csr: statistics source word %h, expected %h", job_out.source_word, held_word);

  assert property (@(posedge clk) disable iff (!rst_n) !resolving |=> $stable(job_out))
  else $error("dof_csr: job bus changed outside the resolution cycle");

  // Ignore the fields the checks leave unread
  logic unused_fields;
  assign unused_fields = ^{queued, write_data, own_context, complete_bits};

  // Cover resolution and update outcomes
  cov_csr_resolve_none :
  cover property (@(posedge clk) disable iff (!rst_n) resolution && queued.prior_src == PRIOR_NONE);

  cov_csr_resolve_address :
  cover property (@(posedge clk) disable iff (!rst_n)
                  resolution && queued.prior_src == PRIOR_ADDRESS);

  cov_csr_resolve_context_hit :
  cover property (@(posedge clk) disable iff (!rst_n) resolution && expect_context);

  cov_csr_resolve_miss_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  resolution && queued.prior_src == PRIOR_CONTEXT && !own_context.valid);

  cov_csr_resolve_miss_geometry :
  cover property (@(posedge clk) disable iff (!rst_n)
                  resolution && queued.prior_src == PRIOR_CONTEXT && own_context.valid &&
                  !geometry_match);

  cov_csr_update_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  context_update && update_valid && !invalidation[job_camera]);

  cov_csr_update_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) context_update && !update_valid);

  cov_csr_invalidate_meets_update :
  cover property (@(posedge clk) disable iff (!rst_n) context_update && invalidation[job_camera]);

endmodule
