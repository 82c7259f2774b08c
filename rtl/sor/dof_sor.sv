// SOR cascade

module dof_sor
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_job_if.sor    job,
    dof_pass_if.sor   pass,
    dof_stream_if.dst grad,
    dof_stream_if.dst flow,
    dof_stream_if.src out
);

  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned EARLY_SUM_STAGE = 3;
  localparam int unsigned LATE_SUM_STAGE = SOR_STAGES - 1;
  localparam int unsigned GRAD_BEAT_W = $bits(grad_beat_t);
  localparam int unsigned FLOW_BEAT_W = $bits(flow_beat_t);
  localparam int unsigned SOR_BEAT_W = $bits(sor_beat_t);

  // Pass control
  logic active;
  logic measure;
  logic from_prop;
  logic flush;
  logic clear;
  logic pass_end;

  assign flush = job.abort;
  assign clear = pass.start || flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
      measure <= 1'b0;
      from_prop <= 1'b0;
    end else if (pass.start) begin
      active <= 1'b1;
      measure <= pass.pass.kind == PASS_MEASURE;
      from_prop <= pass.pass.src == SRC_UPSAMPLE;
    end else if (pass_end) begin
      active <= 1'b0;
    end
  end

  // Latch the pass geometry
  // The core window is the in-frame bounds of the level cut to the core of the padded tile.
  logic [1:0] level;
  logic [COL_W-1:0] halo;
  logic [COL_W-1:0] core_col_end;
  logic [ROW_W-1:0] core_row_end;
  logic [COL_W-1:0] frame_col_first;
  logic [COL_W-1:0] frame_col_last;
  logic [ROW_W-1:0] frame_row_first;
  logic [ROW_W-1:0] frame_row_last;
  logic [PAIR_W-1:0] last_pair;
  logic [ROW_W-1:0] last_row;
  logic [1:0] omega;
  logic [SQ_W-1:0] lambda_sq;
  core_window_t core;

  assign level = pass.pass.level;
  assign halo = COL_W'(HALO >> level);
  assign core_col_end = COL_W'((TILE_W >> level) - 1) - halo;
  assign core_row_end = ROW_W'((TILE_H >> level) - 1) - ROW_W'(halo);
  assign frame_col_first = pass.desc.col_first[level];
  assign frame_col_last = pass.desc.col_last[level];
  assign frame_row_first = pass.desc.row_first[level];
  assign frame_row_last = pass.desc.row_last[level];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pair <= PAIR_W'(MAX_PAIRS - 1);
      last_row <= ROW_W'(TILE_H - 1);
      omega <= '0;
      lambda_sq <= '0;
      core <= '0;
    end else if (pass.start) begin
      last_pair <= PAIR_W'((MAX_PAIRS >> level) - 1);
      last_row <= ROW_W'((TILE_H >> level) - 1);
      omega <= pass.pass.omega;
      lambda_sq <= job.par.lambda_sq;
      core.col_first <= (frame_col_first > halo) ? frame_col_first : halo;
      core.col_last <= (frame_col_last < core_col_end) ? frame_col_last : core_col_end;
      core.row_first <= (frame_row_first > ROW_W'(halo)) ? frame_row_first : ROW_W'(halo);
      core.row_last <= (frame_row_last < core_row_end) ? frame_row_last : core_row_end;
    end
  end

  // Register the input streams
  logic grad_valid;
  logic grad_take;
  logic [GRAD_BEAT_W-1:0] grad_data;
  logic flow_valid;
  logic flow_take;
  logic [FLOW_BEAT_W-1:0] flow_data;
  grad_beat_t grad_beat;
  flow_beat_t flow_beat;

  dof_skid #(
      .WIDTH(GRAD_BEAT_W)
  ) u_grad_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grad.valid),
      .in_ready (grad.ready),
      .in_data  (grad.data),
      .out_valid(grad_valid),
      .out_ready(grad_take),
      .out_data (grad_data)
  );

  dof_skid #(
      .WIDTH(FLOW_BEAT_W)
  ) u_flow_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow.valid),
      .in_ready (flow.ready),
      .in_data  (flow.data),
      .out_valid(flow_valid),
      .out_ready(flow_take),
      .out_data (flow_data)
  );

  // The positions of the input beats are not needed here.
  logic unused_beat_fields;

  assign grad_beat = grad_beat_t'(grad_data);
  assign flow_beat = flow_beat_t'(flow_data);
  assign unused_beat_fields = ^{
          grad_beat.row,
          grad_beat.col,
          grad_beat.eol,
          grad_beat.eop,
          flow_beat.row,
          flow_beat.col,
          flow_beat.eol,
          flow_beat.eop
      };

  // Row-lag buffers and stages
  logic [SOR_STAGES-1:0] lag_wr_en;
  lag_word_t lag_wr_data[SOR_STAGES];
  logic [ROW_W-1:0] lag_claim_row[SOR_STAGES];
  logic [PAIR_W-1:0] lag_claim_pair[SOR_STAGES];
  logic [SOR_STAGES-1:0] lag_claim_ok;
  logic [ROW_W-1:0] lag_wr_row[SOR_STAGES];
  logic [PAIR_W-1:0] lag_wr_pair[SOR_STAGES];
  logic [SOR_STAGES-1:0] lag_rd_step;
  logic [SOR_STAGES-1:0] lag_rd_ready;
  logic [ROW_W-1:0] lag_rd_row[SOR_STAGES];
  logic [PAIR_W-1:0] lag_rd_pair[SOR_STAGES];
  lag_word_t lag_rd_own[SOR_STAGES];
  flow_pair_t lag_rd_lower[SOR_STAGES];

  logic [SOR_STAGES-1:0] stage_claim;
  logic [ROW_W-1:0] stage_claim_row[SOR_STAGES];
  logic [PAIR_W-1:0] stage_claim_pair[SOR_STAGES];
  logic [SOR_STAGES-1:0] stage_space;
  logic [SOR_STAGES-1:0] stage_valid;
  lag_word_t stage_word[SOR_STAGES];
  logic [LANES-1:0] stage_saturated[SOR_STAGES];
  logic [ROW_W-1:0] stage_row[SOR_STAGES];
  logic [PAIR_W-1:0] stage_pair[SOR_STAGES];
  logic [SUM_W-1:0] stage_sum[SOR_STAGES];
  logic [SOR_STAGES-1:0] stage_sum_done;
  logic [SOR_STAGES-1:0] stage_saturated_seen;

  // Join the input streams into the first buffer
  // The first pass of a level below the coarsest starts from the propagation flow, which comes
  // with the gradient words, so that pass takes no flow beats.
  logic input_join;
  logic measure_join;
  logic state_valid;

  assign state_valid = from_prop || flow_valid;
  assign input_join = active && !measure && grad_valid && state_valid &&
      lag_wr_row[0] <= last_row && lag_claim_ok[0];
  assign grad_take = input_join || measure_join || flush;
  assign flow_take = ((input_join && !from_prop) || measure_join || flush);
  assign lag_wr_en[0] = input_join;
  assign lag_wr_data[0] = '{g: grad_beat.g, f: from_prop ? grad_beat.prop : flow_beat.f};
  assign lag_claim_row[0] = lag_wr_row[0];
  assign lag_claim_pair[0] = lag_wr_pair[0];

  for (genvar k = 0; k < SOR_STAGES; k++) begin : g_stage
    dof_sor_lag u_lag (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .last_pair (last_pair),
        .last_row  (last_row),
        .wr_en     (lag_wr_en[k]),
        .wr_data   (lag_wr_data[k]),
        .claim_row (lag_claim_row[k]),
        .claim_pair(lag_claim_pair[k]),
        .claim_ok  (lag_claim_ok[k]),
        .wr_row    (lag_wr_row[k]),
        .wr_pair   (lag_wr_pair[k]),
        .rd_step   (lag_rd_step[k]),
        .rd_ready  (lag_rd_ready[k]),
        .rd_row    (lag_rd_row[k]),
        .rd_pair   (lag_rd_pair[k]),
        .rd_own    (lag_rd_own[k]),
        .rd_lower  (lag_rd_lower[k])
    );

    dof_sor_stage #(
        .SUMS(k == EARLY_SUM_STAGE || k == LATE_SUM_STAGE)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .last_pair     (last_pair),
        .last_row      (last_row),
        .omega         (omega),
        .lambda_sq     (lambda_sq),
        .core          (core),
        .in_ready      (lag_rd_ready[k]),
        .in_row        (lag_rd_row[k]),
        .in_pair       (lag_rd_pair[k]),
        .in_step       (lag_rd_step[k]),
        .in_own        (lag_rd_own[k]),
        .in_lower      (lag_rd_lower[k]),
        .out_claim     (stage_claim[k]),
        .claim_row     (stage_claim_row[k]),
        .claim_pair    (stage_claim_pair[k]),
        .out_space     (stage_space[k]),
        .out_valid     (stage_valid[k]),
        .out_word      (stage_word[k]),
        .out_saturated (stage_saturated[k]),
        .out_row       (stage_row[k]),
        .out_pair      (stage_pair[k]),
        .update_sum    (stage_sum[k]),
        .sum_done      (stage_sum_done[k]),
        .saturated_seen(stage_saturated_seen[k])
    );

    // Chain each stage to the next buffer
    if (k < SOR_STAGES - 1) begin : g_chain
      assign lag_wr_en[k+1] = stage_valid[k];
      assign lag_wr_data[k+1] = stage_word[k];
      assign lag_claim_row[k+1] = stage_claim_row[k];
      assign lag_claim_pair[k+1] = stage_claim_pair[k];
      assign stage_space[k] = lag_claim_ok[k+1];
    end
  end

  // Measure the prior instead of iterating
  // A measurement pass bypasses the stages, so it sends no output beats and no update sums.
  logic [ROW_W-1:0] measure_row;
  logic [PAIR_W-1:0] measure_pair;
  logic [SUM_W-1:0] measure_sum;
  logic measure_done;

  assign measure_join = active && measure && grad_valid && flow_valid && measure_row <= last_row;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      measure_row  <= '0;
      measure_pair <= '0;
    end else if (measure_join) begin
      if (measure_pair == last_pair) begin
        measure_pair <= '0;
        measure_row  <= measure_row + ROW_W'(1);
      end else begin
        measure_pair <= measure_pair + PAIR_W'(1);
      end
    end
  end

  dof_sor_meas u_measure (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .last_pair   (last_pair),
      .last_row    (last_row),
      .core        (core),
      .in_valid    (measure_join),
      .in_row      (measure_row),
      .in_pair     (measure_pair),
      .in_grad     (grad_beat.g),
      .in_flow     (flow_beat.f),
      .residual_sum(measure_sum),
      .sum_done    (measure_done)
  );

  // Reserve output entries
  // The stage pipeline cannot stall, so stage 7 claims an output entry when it starts a pair.
  logic [OUT_COUNT_W-1:0] out_credits;
  logic out_take;

  assign out_take = out.valid && out.ready;
  assign stage_space[LATE_SUM_STAGE] = out_credits != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_credits <= OUT_COUNT_W'(OUT_DEPTH);
    end else begin
      out_credits <= out_credits - OUT_COUNT_W'(stage_claim[LATE_SUM_STAGE]) +
          OUT_COUNT_W'(out_take);
    end
  end

  // Form the output beat
  sor_beat_t last_beat;
  logic last_eol;
  logic out_fifo_ready;
  logic [SOR_BEAT_W-1:0] out_fifo_data;
  logic [OUT_COUNT_W-1:0] out_fifo_count;

  assign last_eol = stage_pair[LATE_SUM_STAGE] == last_pair;
  assign last_beat = '{
          row: stage_row[LATE_SUM_STAGE],
          col: {stage_pair[LATE_SUM_STAGE], 1'b0},
          f: stage_word[LATE_SUM_STAGE].f,
          g: stage_word[LATE_SUM_STAGE].g,
          sat: stage_saturated[LATE_SUM_STAGE],
          eol: last_eol,
          eop: last_eol && stage_row[LATE_SUM_STAGE] == last_row
      };

  dof_fifo #(
      .WIDTH(SOR_BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (stage_valid[LATE_SUM_STAGE]),
      .in_ready (out_fifo_ready),
      .in_data  (last_beat),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out_fifo_data),
      .count    (out_fifo_count)
  );

  assign out.data = sor_beat_t'(out_fifo_data);

  // End the pass
  // The sums are reported once the last beat has left and the late sum has taken its last pair.
  logic last_sent;
  logic unused_fifo_ready;

  assign unused_fifo_ready = out_fifo_ready;
  assign pass_end = active && (measure ? measure_done : last_sent && stage_sum_done[LATE_SUM_STAGE]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_sent <= 1'b0;
    end else if (out_take && out.data.eop) begin
      last_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass.sum_valid <= 1'b0;
      pass.sum3 <= '0;
      pass.sum7 <= '0;
      pass.sat_any <= 1'b0;
    end else begin
      pass.sum_valid <= pass_end && !measure && !flush;
      if (pass_end && !measure) begin
        pass.sum3 <= stage_sum[EARLY_SUM_STAGE];
        pass.sum7 <= stage_sum[LATE_SUM_STAGE];
        pass.sat_any <= |stage_saturated_seen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass.meas_valid <= 1'b0;
      pass.meas_sum   <= '0;
    end else begin
      pass.meas_valid <= pass_end && measure && !flush;
      if (pass_end && measure) begin
        pass.meas_sum <= measure_sum;
      end
    end
  end

  // Report idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.sor_idle <= 1'b1;
    end else begin
      job.sor_idle <= !active && !pass.start && out_fifo_count == '0 && !grad_valid && !flow_valid;
    end
  end

endmodule
