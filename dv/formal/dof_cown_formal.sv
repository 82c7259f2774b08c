// Coarsest flow array ownership harness on an abstract loader and solver

module dof_cown_formal
  import dof_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    abort,
    input logic [             1:0] levels,
    input logic                    prior_en,
    input logic                    tiles_end,
    input logic                    write_go,
    input logic                    write_end,
    input logic [CFLOW_ADDR_W-1:0] write_addr,
    input logic                    write_ready,
    input logic                    pass_end,
    input logic                    level_end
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

  // Keep the job settings from start to start
  logic [1:0] levels_q;
  logic       prior_en_q;

  always_ff @(posedge clk) begin
    levels_q   <= levels;
    prior_en_q <= prior_en;
  end

  assume property (@(posedge clk) levels >= 2'd1 && levels <= 2'd3);
  assume property (@(posedge clk) !checking || start ||
                   (levels == levels_q && prior_en == prior_en_q));

  logic       multi_level;
  logic [1:0] coarsest;
  logic       with_prior;

  assign multi_level = levels > 2'd1;
  assign coarsest = levels - 2'd1;
  assign with_prior = multi_level && prior_en;

  // Run one job at a time, abort held until the units are idle
  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_WAIT,
    LOAD_WRITE,
    LOAD_READY
  } load_state_e;

  typedef enum logic [1:0] {
    SOLVE_IDLE,
    SOLVE_PASS,
    SOLVE_GAP
  } solve_state_e;

  load_state_e load_state;
  solve_state_e solve_state;
  logic offer_pending;
  logic job_active;
  logic idle;

  assign idle = load_state == LOAD_IDLE && !offer_pending && solve_state == SOLVE_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
    end else if (start) begin
      job_active <= 1'b1;
    end else if (abort && idle) begin
      job_active <= 1'b0;
    end
  end

  logic abort_q;

  always_ff @(posedge clk) begin
    abort_q <= checking && abort;
  end

  assume property (@(posedge clk) !start || (!job_active && idle && !abort));
  assume property (@(posedge clk) !abort || job_active);
  assume property (@(posedge clk) !abort_q || abort || !job_active);

  // Abstract loader
  // Like the tile sequencer, it starts the next tile in the other bank while its last one is
  // still offered. It writes a tile's prior only while the array is free and no offered tile
  // still has its prior there: the first tile at job start, every later tile after the take of
  // the one before and that tile's prior_release.
  logic bank_valid;
  logic bank_ready;
  logic take;
  logic prior_release;
  logic array_free;
  logic bank_free;
  logic prior_wr_valid;
  logic write_take;
  logic load_end;

  assign take = bank_valid && bank_ready;
  assign bank_valid = offer_pending;
  assign bank_free = !(offer_pending && solve_state != SOLVE_IDLE);
  assign prior_wr_valid = load_state == LOAD_WRITE && write_go;
  assign write_take = prior_wr_valid && write_ready;
  assign load_end = load_state == LOAD_READY && !offer_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      array_free <= 1'b1;
    end else if (take) begin
      array_free <= 1'b0;
    end else if (prior_release) begin
      array_free <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      offer_pending <= 1'b0;
    end else if (load_end) begin
      offer_pending <= 1'b1;
    end else if (take) begin
      offer_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state <= LOAD_IDLE;
    end else if (abort) begin
      load_state <= LOAD_IDLE;
    end else begin
      unique case (load_state)
        LOAD_IDLE: begin
          if (start) begin
            load_state <= LOAD_WAIT;
          end
        end
        LOAD_WAIT: begin
          if (bank_free && !with_prior) begin
            load_state <= LOAD_READY;
          end else if (bank_free && array_free && !offer_pending) begin
            load_state <= LOAD_WRITE;
          end
        end
        LOAD_WRITE: begin
          if (write_take && write_end) begin
            load_state <= LOAD_READY;
          end
        end
        LOAD_READY: begin
          if (load_end) begin
            load_state <= tiles_end ? LOAD_IDLE : LOAD_WAIT;
          end
        end
        default: load_state <= LOAD_IDLE;
      endcase
    end
  end

  assume property (@(posedge clk) !prior_wr_valid ||
                   (coarsest == 2'd2 ? write_addr >= CFLOW_ADDR_W'(CFLOW_L2_BASE) &&
                                       write_addr < CFLOW_ADDR_W'(CFLOW_WORDS) :
                                       write_addr < CFLOW_ADDR_W'(CFLOW_L2_BASE)));

  // Abstract solver
  // Levels run from the coarsest down, each with a free number of passes. The array is released
  // after the last pass that reads it: the L1 fused pass on three-level jobs, the tile's last L0
  // pass on two-level jobs.
  logic [1:0] level;
  logic       first_of_level;
  logic       pass_start;
  logic       pass_warp;
  logic       pass_reads_array;
  logic       pass_last;
  logic       release_due;

  assign bank_ready = solve_state == SOLVE_IDLE && job_active && !abort;
  assign pass_warp = level != coarsest && (first_of_level || level == 2'd0);
  assign pass_reads_array = multi_level && (level == coarsest || (level + 2'd1 == coarsest && pass_warp));
  assign pass_last = level_end && level == 2'd0;
  assign release_due = multi_level && (coarsest == 2'd2 ? level == 2'd1 && first_of_level : pass_last);
  assign prior_release = solve_state == SOLVE_PASS && pass_end && release_due && !abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_state <= SOLVE_IDLE;
      pass_start <= 1'b0;
      level <= '0;
      first_of_level <= 1'b0;
    end else if (abort) begin
      solve_state <= SOLVE_IDLE;
      pass_start  <= 1'b0;
    end else begin
      pass_start <= 1'b0;
      unique case (solve_state)
        SOLVE_IDLE: begin
          if (take) begin
            solve_state <= SOLVE_GAP;
            level <= coarsest;
            first_of_level <= 1'b1;
          end
        end
        SOLVE_GAP: begin
          solve_state <= SOLVE_PASS;
          pass_start  <= 1'b1;
        end
        SOLVE_PASS: begin
          if (pass_end) begin
            if (pass_last) begin
              solve_state <= SOLVE_IDLE;
            end else begin
              solve_state <= SOLVE_GAP;
              first_of_level <= level_end;
              if (level_end) begin
                level <= level - 2'd1;
              end
            end
          end
        end
        default: solve_state <= SOLVE_IDLE;
      endcase
    end
  end

  assume property (@(posedge clk) !pass_end || !pass_start);

  // Checker under proof
  dof_cown_chk u_cown_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (start),
      .job_abort     (abort),
      .levels        (levels),
      .prior_en      (prior_en),
      .bank_valid    (bank_valid),
      .bank_ready    (bank_ready),
      .prior_release (prior_release),
      .prior_wr_valid(prior_wr_valid),
      .prior_wr_ready(write_ready),
      .prior_wr_we   (1'b1),
      .prior_wr_addr (write_addr),
      .pass_start    (pass_start),
      .pass_level    (level),
      .pass_warp     (pass_warp)
  );

  // Check the model against the checker's owner
  assert property (@(posedge clk) !checking || !job_active || abort || u_cown_chk.aborted ||
                   !multi_level || u_cown_chk.solver_owns == !array_free);
  assert property (@(posedge clk) !checking || !pass_start || !pass_reads_array ||
                   u_cown_chk.array_pass);

  // Reach a second tile's prior and a release on every kind of job
  logic [1:0] takes;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      takes <= '0;
    end else if (take && takes != 2'd3) begin
      takes <= takes + 2'd1;
    end
  end

  cover property (@(posedge clk) checking && levels == 2'd3 && prior_en && takes == 2'd2 &&
                  write_take);
  cover property (@(posedge clk) checking && levels == 2'd2 && prior_en && takes == 2'd2 &&
                  write_take);
  cover property (@(posedge clk) checking && levels == 2'd3 && takes == 2'd2 && prior_release);
  cover property (@(posedge clk) checking && levels == 2'd1 && takes == 2'd2);

endmodule
