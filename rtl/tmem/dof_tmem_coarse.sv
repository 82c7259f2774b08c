// Gradient array and coarse flow arrays

module dof_tmem_coarse
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,

    dof_pass_if.coarse pass,

    dof_mem_port_if.server coarse_rd,
    dof_mem_port_if.server prior_wr,

    dof_stream_if.dst sink,
    dof_stream_if.src stored,

    output logic busy
);

  localparam int unsigned L1_WORDS = L1_PIXELS / CFLOW_WORD_PX;
  localparam int unsigned L2_WORDS = L2_PIXELS / CFLOW_WORD_PX;
  localparam int unsigned L1_ADDR_W = $clog2(L1_WORDS);
  localparam int unsigned L2_ADDR_W = $clog2(L2_WORDS);
  localparam int unsigned WORD_W = CFLOW_WORD_PX * $bits(flow_t);
  localparam int unsigned L1_WORD_COL_BITS = $clog2(L1_W / CFLOW_WORD_PX);
  localparam int unsigned L2_WORD_COL_BITS = $clog2(L2_W / CFLOW_WORD_PX);
  localparam int unsigned L1_PAIR_BITS = $clog2(L1_W / LANES);
  localparam logic [CFLOW_ADDR_W-1:0] L2_BASE = CFLOW_ADDR_W'(CFLOW_L2_BASE);

  // Latch the pass
  logic [1:0] level;
  logic first_of_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
      first_of_level <= 1'b0;
    end else if (pass.start) begin
      level <= pass.pass.level;
      first_of_level <= pass.pass.first_of_level && pass.pass.kind != PASS_MEASURE;
    end
  end

  // Take stage 7 beats
  // Every beat is taken at once. A flow word is written after its second beat, and the gradient
  // pair of every beat on the first pass of the level.
  sor_beat_t beat;
  logic take;
  logic word_end;
  flow_t [LANES-1:0] first_half;

  logic flow_write;
  logic flow_write_l2;
  logic flow_write_eop;
  logic [WORD_W-1:0] flow_write_data;
  logic [L1_ADDR_W-1:0] l1_sink_addr;
  logic [L2_ADDR_W-1:0] l2_sink_addr;

  logic grad_write;
  logic [1:0] grad_write_level;
  logic [ROW_W-1:0] grad_write_row;
  logic [L1_PAIR_BITS-1:0] grad_write_pair;
  grad_t [LANES-1:0] grad_write_data;

  logic eop_written;

  assign beat = sink.data;
  assign sink.ready = 1'b1;
  assign take = sink.valid;
  assign word_end = beat.col[1];

  always_ff @(posedge clk) begin
    if (take && !word_end) begin
      first_half <= beat.f;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_write <= 1'b0;
      flow_write_eop <= 1'b0;
      grad_write <= 1'b0;
      eop_written <= 1'b0;
      pass.coarse_done <= 1'b0;
    end else begin
      flow_write <= take && word_end;
      flow_write_eop <= take && word_end && beat.eop;
      grad_write <= take && first_of_level;
      eop_written <= flow_write_eop;
      pass.coarse_done <= eop_written && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (take && word_end) begin
      flow_write_l2 <= level == 2'd2;
      l1_sink_addr <= L1_ADDR_W'({beat.row, beat.col[L1_WORD_COL_BITS+1:2]});
      l2_sink_addr <= L2_ADDR_W'({beat.row, beat.col[L2_WORD_COL_BITS+1:2]});
      flow_write_data <= {beat.f, first_half};
    end
    if (take) begin
      grad_write_level <= level;
      grad_write_row   <= beat.row;
      grad_write_pair  <= beat.col[L1_PAIR_BITS:1];
      grad_write_data  <= beat.g;
    end
  end

  // Decode the array of each request
  logic read_l2;
  logic prior_l2;
  logic l1_read_ready;
  logic l2_read_ready;
  logic l1_prior_ready;
  logic l2_prior_ready;
  logic [CFLOW_ADDR_W-1:0] read_l2_offset;
  logic [CFLOW_ADDR_W-1:0] prior_l2_offset;

  assign read_l2 = coarse_rd.req_addr >= L2_BASE;
  assign prior_l2 = prior_wr.req_addr >= L2_BASE;
  assign read_l2_offset = coarse_rd.req_addr - L2_BASE;
  assign prior_l2_offset = prior_wr.req_addr - L2_BASE;

  assign coarse_rd.req_ready = read_l2 ? l2_read_ready : l1_read_ready;
  assign prior_wr.req_ready = prior_l2 ? l2_prior_ready : l1_prior_ready;

  // Hold the flow arrays
  logic l1_read_done;
  logic l2_read_done;
  logic [WORD_W-1:0] l1_read_data;
  logic [WORD_W-1:0] l2_read_data;
  logic l1_busy;
  logic l2_busy;

  dof_tmem_coarse_flow #(
      .DEPTH(L1_WORDS)
  ) u_l1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .sink_valid (flow_write && !flow_write_l2),
      .sink_addr  (l1_sink_addr),
      .sink_data  (flow_write_data),
      .read_valid (coarse_rd.req_valid && !read_l2),
      .read_ready (l1_read_ready),
      .read_addr  (coarse_rd.req_addr[L1_ADDR_W-1:0]),
      .read_done  (l1_read_done),
      .read_data  (l1_read_data),
      .prior_valid(prior_wr.req_valid && !prior_l2),
      .prior_ready(l1_prior_ready),
      .prior_addr (prior_wr.req_addr[L1_ADDR_W-1:0]),
      .prior_data (prior_wr.req_wdata),
      .busy       (l1_busy)
  );

  dof_tmem_coarse_flow #(
      .DEPTH(L2_WORDS)
  ) u_l2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .sink_valid (flow_write && flow_write_l2),
      .sink_addr  (l2_sink_addr),
      .sink_data  (flow_write_data),
      .read_valid (coarse_rd.req_valid && read_l2),
      .read_ready (l2_read_ready),
      .read_addr  (read_l2_offset[L2_ADDR_W-1:0]),
      .read_done  (l2_read_done),
      .read_data  (l2_read_data),
      .prior_valid(prior_wr.req_valid && prior_l2),
      .prior_ready(l2_prior_ready),
      .prior_addr (prior_l2_offset[L2_ADDR_W-1:0]),
      .prior_data (prior_wr.req_wdata),
      .busy       (l2_busy)
  );

  // Register the read response
  logic response_valid;
  logic [WORD_W-1:0] response_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= l1_read_done || l2_read_done;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_read_done || l2_read_done) begin
      response_data <= l2_read_done ? l2_read_data : l1_read_data;
    end
  end

  assign coarse_rd.rsp_valid = response_valid;
  assign coarse_rd.rsp_rdata = response_data;
  assign prior_wr.rsp_valid  = 1'b0;
  assign prior_wr.rsp_rdata  = '0;

  // Hold the gradient array and stream it on stored passes
  logic grad_busy;

  dof_tmem_coarse_grad u_grad (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .sink_level(grad_write_level),
      .sink_valid(grad_write),
      .sink_row  (grad_write_row),
      .sink_pair (grad_write_pair),
      .sink_data (grad_write_data),
      .start     (pass.start && pass.pass.kind == PASS_STORED),
      .level     (pass.pass.level),
      .stored    (stored),
      .busy      (grad_busy)
  );

  // The request kinds, the upper parts of the offsets and the positions implied by the raster
  // order are fixed by the contracts, and saturation only matters on L0.
  logic unused_fields;

  assign unused_fields = ^{
          beat.sat,
          beat.eol,
          beat.col[COL_W-1],
          beat.col[0],
          coarse_rd.req_we,
          coarse_rd.req_wdata,
          prior_wr.req_we,
          read_l2_offset[CFLOW_ADDR_W-1:L2_ADDR_W],
          prior_l2_offset[CFLOW_ADDR_W-1:L2_ADDR_W]
      };

  assign busy = flow_write || grad_write || eop_written || pass.coarse_done || response_valid ||
      l1_busy || l2_busy || grad_busy;

`ifndef SYNTHESIS
  // Check the request kinds and the beat levels
  assert property (@(posedge clk) disable iff (!rst_n) coarse_rd.req_valid |-> !coarse_rd.req_we)
  else $error("dof_tmem_coarse: write on the coarse read port");

  assert property (@(posedge clk) disable iff (!rst_n) prior_wr.req_valid |-> prior_wr.req_we)
  else $error("dof_tmem_coarse: read on the prior write port");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> level == 2'd1 || level == 2'd2)
  else $error("dof_tmem_coarse: stage 7 beat on level %0d", level);
`endif

endmodule
