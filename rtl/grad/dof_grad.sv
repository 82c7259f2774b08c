// Spatio-temporal gradient filter

module dof_grad
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.grad   job,
    dof_pass_if.unit  pass,
    dof_stream_if.dst frame,
    dof_stream_if.src grad
);

  localparam int unsigned ASUM_W = SAMPLE_W + 2;
  localparam int unsigned DT_W = SAMPLE_W + 1;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned PAIRS = TILE_W / LANES;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned PE_LATENCY = 15;
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_W = 8;

  // Line entry of one pixel
  typedef struct packed {
    logic [ASUM_W-1:0] asum;
    logic signed [DT_W-1:0] dt;
    logic bad;
    pix_flags_t flags;
    flow_t prop;
  } line_px_t;

  typedef line_px_t [LANES-1:0] line_pair_t;
  localparam int unsigned LINE_W = $bits(line_pair_t);

  // Output side information
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic eol;
    logic eop;
  } pos_t;

  frame_beat_t in_beat;
  logic unused_marks;
  assign in_beat = frame.data;
  assign unused_marks = in_beat.eol ^ in_beat.eop;

  // Pass geometry
  logic [PAIR_W:0] last_pair;
  logic [ROW_W-1:0] last_row;
  logic active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pair <= (PAIR_W + 1)'(PAIRS - 1);
      last_row  <= ROW_W'(TILE_H - 1);
    end else if (pass.start) begin
      last_pair <= (PAIR_W + 1)'((PAIRS >> pass.pass.level) - 1);
      last_row  <= ROW_W'((TILE_H >> pass.pass.level) - 1);
    end
  end

  // Input and read positions
  logic [ROW_W-1:0] in_row;
  logic [PAIR_W:0] in_pair;
  logic in_done;
  logic [ROW_W-1:0] rd_row;
  logic [PAIR_W:0] rd_pair;
  logic rd_started;
  logic rd_flush;
  logic rd_done;
  logic [ROW_W-1:0] need_row;
  logic input_ahead;
  logic slot_free;
  logic credit_ok;
  logic read_issue;
  logic flush_issue;
  logic in_take;
  logic [CREDIT_W-1:0] inflight;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic emit_push;

  assign need_row = (rd_row == last_row) ? last_row : rd_row + ROW_W'(1);
  assign input_ahead = in_done || (in_row > need_row) || (in_row == need_row && in_pair > rd_pair);
  assign slot_free = ({1'b0, in_row} <= {1'b0, rd_row} + (ROW_W + 1)'(2));
  assign credit_ok = (CREDIT_W'(fifo_count) + inflight) < CREDIT_W'(FIFO_DEPTH - 2);
  assign read_issue = active && !rd_flush && !rd_done && input_ahead && credit_ok;
  assign flush_issue = active && rd_flush && credit_ok;
  assign in_take = frame.valid && frame.ready;
  assign frame.ready = job.abort || (active && !in_done && slot_free);

  // Track the input raster
  always_ff @(posedge clk) begin
    if (!rst_n || job.abort || pass.start) begin
      in_row  <= '0;
      in_pair <= '0;
      in_done <= 1'b0;
    end else if (in_take && active) begin
      if (in_pair == last_pair) begin
        in_pair <= '0;
        if (in_row == last_row) begin
          in_done <= 1'b1;
        end else begin
          in_row <= in_row + ROW_W'(1);
        end
      end else begin
        in_pair <= in_pair + (PAIR_W + 1)'(1);
      end
    end
  end

  // Track the read raster
  always_ff @(posedge clk) begin
    if (!rst_n || job.abort) begin
      active <= 1'b0;
      rd_row <= '0;
      rd_pair <= '0;
      rd_started <= 1'b0;
      rd_flush <= 1'b0;
      rd_done <= 1'b0;
    end else if (pass.start) begin
      active <= 1'b1;
      rd_row <= '0;
      rd_pair <= '0;
      rd_started <= 1'b0;
      rd_flush <= 1'b0;
      rd_done <= 1'b0;
    end else begin
      if (read_issue) begin
        rd_started <= 1'b1;
        if (rd_pair == last_pair) begin
          rd_pair <= '0;
          if (rd_row == last_row) begin
            rd_flush <= 1'b1;
          end else begin
            rd_row <= rd_row + ROW_W'(1);
          end
        end else begin
          rd_pair <= rd_pair + (PAIR_W + 1)'(1);
        end
      end
      if (flush_issue) begin
        rd_flush <= 1'b0;
        rd_done  <= 1'b1;
        active   <= 1'b0;
      end
    end
  end

  // Convert an input lane to a line entry
  function automatic line_px_t to_line(input frame_beat_t beat, input int lane);
    line_px_t entry;
    entry.asum = ASUM_W'(beat.prev[lane]) + {1'b0, beat.cur[lane], 1'b0} + ASUM_W'(beat.next[lane]);
    entry.dt = $signed({1'b0, beat.next[lane]}) - $signed({1'b0, beat.prev[lane]});
    entry.bad = |beat.bad[lane];
    entry.flags.warp_invalid = |beat.warp_invalid[lane];
    entry.flags.input_bad = |beat.raw_bad[lane];
    entry.prop.u = beat.up[lane];
    entry.prop.v = beat.vp[lane];
    entry.prop.x = beat.xp[lane];
    return entry;
  endfunction

  line_pair_t in_line;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_line[lane] = to_line(in_beat, lane);
    end
  end

  // Row slots
  line_pair_t slot_data[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    dof_rf_1r1w #(
        .DEPTH(PAIRS),
        .WIDTH(LINE_W)
    ) u_line (
        .clk  (clk),
        .we   (in_take && active && (in_row[1:0] == 2'(slot))),
        .waddr(in_pair[PAIR_W-1:0]),
        .wdata(in_line),
        .re   (read_issue),
        .raddr(rd_pair[PAIR_W-1:0]),
        .rdata(slot_data[slot])
    );
  end

  // Read stage bookkeeping
  logic ra_valid;
  logic ra_flush;
  logic [ROW_W-1:0] ra_row;
  logic [PAIR_W:0] ra_pair;
  logic [1:0] ra_slot_up;
  logic [1:0] ra_slot_mid;
  logic [1:0] ra_slot_down;
  logic ra_first;

  always_ff @(posedge clk) begin
    if (!rst_n || job.abort) begin
      ra_valid <= 1'b0;
      ra_flush <= 1'b0;
    end else begin
      ra_valid <= read_issue;
      ra_flush <= flush_issue;
    end
    ra_row <= rd_row;
    ra_pair <= rd_pair;
    ra_slot_up <= (rd_row == '0) ? rd_row[1:0] : rd_row[1:0] - 2'd1;
    ra_slot_mid <= rd_row[1:0];
    ra_slot_down <= (rd_row == last_row) ? rd_row[1:0] : rd_row[1:0] + 2'd1;
    ra_first <= !rd_started;
  end

  // Sliding window: three rows of the previous and current pair
  line_pair_t win_prev[3];
  line_pair_t win_cur[3];
  line_pair_t new_pair[3];
  logic [ROW_W-1:0] win_row;

  assign new_pair[0] = slot_data[ra_slot_up];
  assign new_pair[1] = slot_data[ra_slot_mid];
  assign new_pair[2] = slot_data[ra_slot_down];

  // Emission of one output pair
  logic em_valid;
  logic [ROW_W-1:0] em_row;
  logic [PAIR_W-1:0] em_pair;
  logic em_right_edge;
  line_px_t em_left[3];
  line_pair_t em_centre[3];
  line_px_t em_right[3];

  always_ff @(posedge clk) begin
    if (!rst_n || job.abort) begin
      em_valid <= 1'b0;
    end else begin
      em_valid <= (ra_valid && !ra_first) || ra_flush;
    end
    if (ra_valid) begin
      for (int r = 0; r < 3; r++) begin
        win_prev[r] <= win_cur[r];
        win_cur[r]  <= new_pair[r];
      end
      if (ra_pair == '0) begin
        win_row <= ra_row;
      end
    end
    if (ra_flush || (ra_valid && ra_pair == '0)) begin
      // Row end: the last pair of the held row, right edge clamped
      em_row <= win_row;
      em_pair <= last_pair[PAIR_W-1:0];
      em_right_edge <= 1'b1;
      for (int r = 0; r < 3; r++) begin
        em_left[r]   <= win_prev[r][1];
        em_centre[r] <= win_cur[r];
        em_right[r]  <= win_cur[r][1];
      end
    end else begin
      em_row <= ra_row;
      em_pair <= ra_pair[PAIR_W-1:0] - PAIR_W'(1);
      em_right_edge <= 1'b0;
      for (int r = 0; r < 3; r++) begin
        em_left[r]   <= (ra_pair == (PAIR_W + 1)'(1)) ? win_cur[r][0] : win_prev[r][1];
        em_centre[r] <= win_cur[r];
        em_right[r]  <= new_pair[r][0];
      end
    end
  end

  // Neighbourhoods of the two lanes
  logic [LANES-1:0][2:0][2:0][ASUM_W-1:0] nb_asum;
  logic [LANES-1:0][2:0][2:0][DT_W-1:0] nb_dt;
  logic [LANES-1:0] nb_bad;

  always_comb begin
    nb_bad = '0;
    for (int r = 0; r < 3; r++) begin
      nb_asum[0][r][0] = em_left[r].asum;
      nb_asum[0][r][1] = em_centre[r][0].asum;
      nb_asum[0][r][2] = em_centre[r][1].asum;
      nb_asum[1][r][0] = em_centre[r][0].asum;
      nb_asum[1][r][1] = em_centre[r][1].asum;
      nb_asum[1][r][2] = em_right[r].asum;
      nb_dt[0][r][0] = em_left[r].dt;
      nb_dt[0][r][1] = em_centre[r][0].dt;
      nb_dt[0][r][2] = em_centre[r][1].dt;
      nb_dt[1][r][0] = em_centre[r][0].dt;
      nb_dt[1][r][1] = em_centre[r][1].dt;
      nb_dt[1][r][2] = em_right[r].dt;
      nb_bad[0] = nb_bad[0] | em_left[r].bad | em_centre[r][0].bad | em_centre[r][1].bad;
      nb_bad[1] = nb_bad[1] | em_centre[r][0].bad | em_centre[r][1].bad | em_right[r].bad;
    end
  end

  // Per-pixel datapaths
  grad_t [LANES-1:0] pe_grad;
  flow_t [LANES-1:0] pe_prop;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    dof_grad_pe u_pe (
        .clk         (clk),
        .asum        (nb_asum[lane]),
        .dt          (nb_dt[lane]),
        .any_bad     (nb_bad[lane]),
        .centre_flags(em_centre[1][lane].flags),
        .prop        (em_centre[1][lane].prop),
        .k0          (job.par.k0),
        .k1          (job.par.k1),
        .shift_s     (job.par.shift_s),
        .shift_t     (job.par.shift_t),
        .alpha_sq    (job.par.alpha_sq),
        .lambda_sq   (job.par.lambda_sq),
        .g           (pe_grad[lane]),
        .g_prop      (pe_prop[lane])
    );
  end

  // Position and valid alongside the datapath
  pos_t em_pos;
  pos_t [PE_LATENCY-1:0] pos_pipe;
  logic [PE_LATENCY-1:0] valid_pipe;

  assign em_pos.row = em_row;
  assign em_pos.col = COL_W'({em_pair, 1'b0});
  assign em_pos.eol = em_right_edge;
  assign em_pos.eop = em_right_edge && (em_row == last_row);

  always_ff @(posedge clk) begin
    if (!rst_n || job.abort) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PE_LATENCY-2:0], em_valid};
    end
    pos_pipe <= {pos_pipe[PE_LATENCY-2:0], em_pos};
  end

  assign emit_push = valid_pipe[PE_LATENCY-1];

  // Credit for reads in flight ahead of the output buffer
  // The first read of a pass only fills the window and emits nothing, so it takes no credit.
  always_ff @(posedge clk) begin
    if (!rst_n || job.abort) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + CREDIT_W'((read_issue && rd_started) || flush_issue)
          - CREDIT_W'(emit_push);
    end
  end

  // Output buffer
  grad_beat_t out_beat;
  logic fifo_in_ready;
  logic fifo_out_valid;
  grad_beat_t fifo_out_data;

  always_comb begin
    out_beat.row = pos_pipe[PE_LATENCY-1].row;
    out_beat.col = pos_pipe[PE_LATENCY-1].col;
    out_beat.eol = pos_pipe[PE_LATENCY-1].eol;
    out_beat.eop = pos_pipe[PE_LATENCY-1].eop;
    out_beat.g = pe_grad;
    out_beat.prop = pe_prop;
  end

  dof_fifo #(
      .WIDTH($bits(grad_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !job.abort),
      .in_valid (emit_push),
      .in_ready (fifo_in_ready),
      .in_data  (out_beat),
      .out_valid(fifo_out_valid),
      .out_ready(grad.ready || job.abort),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  assign grad.valid = fifo_out_valid && !job.abort;
  assign grad.data  = fifo_out_data;

  // Idle once no beat is in the read stage, the datapath or the output buffer
  // The buffer and the stages are cleared by an abort, so no beat of an aborted job is left for
  // the next one.
  assign job.grad_idle = !ra_valid && !ra_flush && !em_valid && valid_pipe == '0 &&
      fifo_count == '0;

`ifndef SYNTHESIS
  // Credit keeps the output buffer from overflowing
  assert property (@(posedge clk) disable iff (!rst_n) emit_push |-> fifo_in_ready);
  // Input raster matches the stream's own positions
  assert property (@(posedge clk) disable iff (!rst_n || job.abort)
      in_take && active |-> in_beat.row == in_row && in_beat.col == COL_W'({in_pair[PAIR_W-1:0], 1'b0}));
  // Every credit is returned by the end of a pass
  assert property (@(posedge clk) disable iff (!rst_n) pass.start |-> inflight == '0);
  // No input beat outside a pass
  assert property (@(posedge clk) disable iff (!rst_n || job.abort) frame.valid |-> active);
  // Output stream holds until taken
  assert property (@(posedge clk) disable iff (!rst_n || job.abort)
      grad.valid && !grad.ready |=> grad.valid && $stable(
      grad.data
  ));
`endif

endmodule
