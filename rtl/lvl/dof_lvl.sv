// Level and pass scheduler

module dof_lvl
  import dof_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          dof_job_if.lvl     job,
          dof_bank_if.solver bank,
          dof_pass_if.ctrl   pass,

    dof_mem_port_if.client rec_source,
    dof_mem_port_if.client coarse_rd,
    dof_stream_if.src      flow,
    dof_stream_if.src      prop,
    dof_recown_if.solver   recown,
    dof_stream_if.src      drain_desc
);

  typedef enum logic [3:0] {
    STATE_WAIT_BANK,
    STATE_LEVEL,
    STATE_LIMITS,
    STATE_START,
    STATE_RUN,
    STATE_REJECT,
    STATE_COMPARE,
    STATE_DECIDE,
    STATE_FINISH,
    STATE_ABORT
  } state_e;

  state_e                   state;
  tile_desc_t               tile;
  logic       [        1:0] level;
  logic       [        1:0] coarsest_level;
  logic       [        3:0] pass_number;
  logic       [        3:0] pass_count;
  logic                     guard_fired;

  logic       [COUNT_W-1:0] core_count;
  logic       [  SUM_W-1:0] div_limit;
  logic       [  SUM_W-1:0] stop_limit;
  logic       [  SUM_W-1:0] reject_limit;
  logic       [  SUM_W-1:0] prior_residual;
  logic                     residual_seen;
  logic       [  SUM_W-1:0] sum3;
  logic       [  SUM_W-1:0] sum7;
  logic                     saturated;
  logic                     sums_seen;
  logic                     sink_seen;
  logic                     coarse_seen;
  logic                     report_seen;
  logic                     above_stage3;
  logic                     above_div_limit;
  logic                     within_stop_limit;
  logic                     guard_fires;
  logic                     stop_met;
  logic                     level_done;

  logic                     pass_start;
  pass_t                    pass_desc;
  logic                     bank_ready;
  logic                     release_valid;
  logic                     release_bank;
  logic                     solver_release;
  logic                     prior_release;
  logic                     prior_release_due;
  logic                     desc_valid;
  tile_desc_t               desc_data;

  logic                     source_idle;
  logic                     stop_enabled;
  logic                     prior_usable;
  logic                     measure_first;
  logic                     pass_fused;
  logic       [        1:0] levels_minus_one;

  // Decode the schedule
  assign levels_minus_one = job.par.levels - 2'd1;
  assign stop_enabled = job.par.stop_thresh != '0;
  assign prior_usable = job.job.prior_en && !tile.prior_rej && level == coarsest_level;
  // Pass 0 is the prior measurement, at the coarsest level of a tile only. PROGRESS shows level
  // and pass, so both are set in the same cycle, with the tile's first level here.
  assign measure_first = job.job.prior_en && job.par.reject_thresh != '0;
  assign pass_fused = pass_number == 4'd1 || level == 2'd0;

  // Stage 7 reports through the record former on L0 and the coarse flow arrays above it
  assign report_seen = (level == 2'd0) ? sink_seen : coarse_seen;

  // Free the coarsest flow array after the upsampler's last read of it
  // That read is in the L1 fused pass of a three-level job and in every L0 pass of a two-level
  // job, so the release waits for the tile's last L0 pass there.
  assign prior_release_due = (coarsest_level == 2'd2 && level == 2'd1 && pass_number == 4'd1) ||
      (coarsest_level == 2'd1 && level == 2'd0 && level_done);

  assign guard_fires = job.par.guard_en && ((above_stage3 && above_div_limit) || saturated);
  assign stop_met = stop_enabled && within_stop_limit;
  assign level_done = stop_met || pass_number == pass_count;

  // Step through levels and passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_WAIT_BANK;
      tile <= '0;
      level <= '0;
      coarsest_level <= '0;
      pass_number <= '0;
      pass_count <= '0;
      guard_fired <= 1'b0;
      core_count <= '0;
      div_limit <= '0;
      stop_limit <= '0;
      reject_limit <= '0;
      prior_residual <= '0;
      residual_seen <= 1'b0;
      sum3 <= '0;
      sum7 <= '0;
      saturated <= 1'b0;
      sums_seen <= 1'b0;
      sink_seen <= 1'b0;
      coarse_seen <= 1'b0;
      above_stage3 <= 1'b0;
      above_div_limit <= 1'b0;
      within_stop_limit <= 1'b0;
      pass_start <= 1'b0;
      pass_desc <= '0;
      bank_ready <= 1'b0;
      release_valid <= 1'b0;
      release_bank <= 1'b0;
      solver_release <= 1'b0;
      prior_release <= 1'b0;
      desc_valid <= 1'b0;
      desc_data <= '0;
    end else begin
      pass_start <= 1'b0;
      release_valid <= 1'b0;
      solver_release <= 1'b0;
      prior_release <= 1'b0;

      // Hand the descriptor to the drain
      if (drain_desc.ready || job.abort) begin
        desc_valid <= 1'b0;
      end

      // Collect the end-of-pass reports
      if (pass.sum_valid) begin
        sums_seen <= 1'b1;
        sum3 <= pass.sum3;
        sum7 <= pass.sum7;
        saturated <= pass.sat_any;
      end
      if (pass.sink_done) begin
        sink_seen <= 1'b1;
      end
      if (pass.coarse_done) begin
        coarse_seen <= 1'b1;
      end
      if (pass.meas_valid) begin
        residual_seen  <= 1'b1;
        prior_residual <= pass.meas_sum;
      end

      unique case (state)
        STATE_WAIT_BANK: begin
          bank_ready <= !job.abort;
          if (bank.valid && bank_ready) begin
            bank_ready <= 1'b0;
            tile <= bank.desc;
            tile.diverged <= 1'b0;
            tile.prior_rej <= 1'b0;
            tile.pass_limit <= 1'b0;
            coarsest_level <= levels_minus_one;
            level <= levels_minus_one;
            pass_number <= measure_first ? 4'd0 : 4'd1;
            guard_fired <= 1'b0;
            state <= STATE_LEVEL;
          end
        end

        // The pass number of the level's first pass was set with the level
        STATE_LEVEL: begin
          unique case (level)
            2'd0: pass_count <= job.par.passes_l0;
            2'd1: pass_count <= job.par.passes_l1;
            default: pass_count <= job.par.passes_l2;
          endcase
          core_count <= tile.core_count[level];
          state <= STATE_LIMITS;
        end

        STATE_LIMITS: begin
          div_limit <= job.par.div_thresh * core_count;
          stop_limit <= job.par.stop_thresh * core_count;
          reject_limit <= job.par.reject_thresh * core_count;
          state <= STATE_START;
        end

        // Describe the next pass
        // L0 has no gradient array, so every L0 pass is fused and recomputes its propagation flow.
        STATE_START: begin
          if (source_idle) begin
            pass_start <= 1'b1;
            if (pass_number == 4'd0) begin
              pass_desc.kind <= PASS_MEASURE;
            end else if (pass_fused) begin
              pass_desc.kind <= PASS_FUSED;
            end else begin
              pass_desc.kind <= PASS_STORED;
            end
            if (pass_number == 4'd0) begin
              pass_desc.src <= SRC_PRIOR;
            end else if (pass_number != 4'd1) begin
              pass_desc.src <= SRC_ARRAY;
            end else if (level != coarsest_level) begin
              pass_desc.src <= SRC_UPSAMPLE;
            end else begin
              pass_desc.src <= prior_usable ? SRC_PRIOR : SRC_ZERO;
            end
            pass_desc.warp <= pass_number != 4'd0 && pass_fused && level != coarsest_level;
            pass_desc.level <= level;
            pass_desc.pass_index <= pass_number;
            pass_desc.first_of_level <= pass_number == 4'd1;
            pass_desc.last_of_level <= pass_number == pass_count;
            pass_desc.final_pass <= level == 2'd0 && pass_number == pass_count;
            pass_desc.omega <= guard_fired ? OMEGA_1_00 : job.par.omega;
            pass_desc.bank <= tile.bank;
            sums_seen <= 1'b0;
            sink_seen <= 1'b0;
            coarse_seen <= 1'b0;
            residual_seen <= 1'b0;
            state <= STATE_RUN;
          end
        end

        STATE_RUN: begin
          if (pass_number == 4'd0) begin
            if (residual_seen) begin
              state <= STATE_REJECT;
            end
          end else if (sums_seen && report_seen && source_idle) begin
            state <= STATE_COMPARE;
          end
        end

        // Judge the prior and start pass 1
        STATE_REJECT: begin
          tile.prior_rej <= prior_residual > reject_limit;
          pass_number <= 4'd1;
          state <= STATE_START;
        end

        STATE_COMPARE: begin
          above_stage3 <= sum7 > sum3;
          above_div_limit <= sum7 > div_limit;
          within_stop_limit <= sum7 <= stop_limit;
          state <= STATE_DECIDE;
        end

        STATE_DECIDE: begin
          if (guard_fires) begin
            guard_fired   <= 1'b1;
            tile.diverged <= 1'b1;
          end
          prior_release <= prior_release_due;
          if (!level_done) begin
            pass_number <= pass_number + 4'd1;
            state <= STATE_START;
          end else begin
            if (stop_enabled && !stop_met) begin
              tile.pass_limit <= 1'b1;
            end
            // A level below the coarsest has no prior measurement, so it starts with pass 1.
            if (level == 2'd0) begin
              state <= STATE_FINISH;
            end else begin
              level <= level - 2'd1;
              pass_number <= 4'd1;
              state <= STATE_LEVEL;
            end
          end
        end

        // Release the rows, the bank and the tile
        STATE_FINISH: begin
          if (!desc_valid) begin
            solver_release <= 1'b1;
            release_valid <= 1'b1;
            release_bank <= tile.bank;
            desc_valid <= 1'b1;
            desc_data <= tile;
            state <= STATE_WAIT_BANK;
          end
        end

        // Give the bank back without handing the rows over
        // The row table is rebuilt at the next job start, and some rows may still belong to the
        // drain of the previous tile, so solver_release is not pulsed here.
        STATE_ABORT: begin
          release_valid <= 1'b1;
          release_bank <= tile.bank;
          state <= STATE_WAIT_BANK;
        end

        default: state <= STATE_WAIT_BANK;
      endcase

      // Abandon the tile on abort
      if (job.abort && state != STATE_WAIT_BANK && state != STATE_ABORT) begin
        pass_start <= 1'b0;
        solver_release <= 1'b0;
        prior_release <= 1'b0;
        release_valid <= 1'b0;
        desc_valid <= 1'b0;
        state <= STATE_ABORT;
      end
    end
  end

  // Hold back a pass start that meets the first abort cycle
  // The start was registered in STATE_START a cycle before the abort rose, and no pass may start
  // while the abort is raised.
  logic pass_go;

  assign pass_go = pass_start && !job.abort;

  // Flow source
  dof_lvl_source u_source (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (job.abort),
      .start     (pass_go),
      .source    (pass_desc.src),
      .level     (pass_desc.level),
      .warp      (pass_desc.warp),
      .owner     (recown.owner),
      .rec_source(rec_source),
      .coarse_rd (coarse_rd),
      .flow      (flow),
      .prop      (prop),
      .idle      (source_idle)
  );

  // Drive the unit outputs
  assign pass.start = pass_go;
  assign pass.pass = pass_desc;
  assign pass.desc = tile;

  assign bank.ready = bank_ready;
  assign bank.release_valid = release_valid;
  assign bank.release_bank = release_bank;
  assign bank.prior_release = prior_release;

  assign recown.solver_release = solver_release;

  assign drain_desc.valid = desc_valid;
  assign drain_desc.data = desc_data;

  assign job.lvl_idle = state == STATE_WAIT_BANK && !desc_valid && !release_valid && source_idle;
  assign job.prog_tx = tile.tx;
  assign job.prog_ty = tile.ty;
  assign job.prog_level = level;
  assign job.prog_pass = pass_number;

endmodule
