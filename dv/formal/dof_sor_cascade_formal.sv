// SOR stage cascade formal harness

module dof_sor_cascade_formal
  import dof_pkg::*;
  import dof_sor_pkg::*;
#(
    parameter int unsigned STAGES = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic         [     1:0] next_level,
    input logic                    write,
    input lag_word_t               write_data,
    input logic                    step,
    input logic         [     1:0] omega,
    input logic         [SQ_W-1:0] lambda_sq,
    input core_window_t            core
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

  // Latch the level geometry with each clear
  logic [1:0] level;
  logic [PAIR_W-1:0] last_pair;
  logic [ROW_W-1:0] last_row;

  assume property (@(posedge clk) next_level <= 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      level <= next_level;
      last_pair <= PAIR_W'((MAX_PAIRS >> next_level) - 1);
      last_row <= ROW_W'((TILE_H >> next_level) - 1);
    end
  end

  assert property (@(posedge clk) !(reset_seen && rst_n) ||
                  (level <= 2'd2 && last_pair == PAIR_W'((MAX_PAIRS >> level) - 1) &&
                   last_row == ROW_W'((TILE_H >> level) - 1)));

  // Number a position in raster order
  localparam int unsigned INDEX_W = ROW_W + PAIR_W + 1;

  function automatic logic [INDEX_W-1:0] raster(input logic [1:0] lvl, input logic [ROW_W-1:0] row,
                                                input logic [PAIR_W-1:0] pair);
    return (INDEX_W'(row) << (PAIR_W - 32'(lvl))) + INDEX_W'(pair);
  endfunction

  // Buffers and stages
  logic [STAGES:0] lag_wr_en;
  lag_word_t lag_wr_data[STAGES+1];
  logic [ROW_W-1:0] lag_claim_row[STAGES+1];
  logic [PAIR_W-1:0] lag_claim_pair[STAGES+1];
  logic [STAGES:0] lag_claim_ok;
  logic [ROW_W-1:0] lag_wr_row[STAGES+1];
  logic [PAIR_W-1:0] lag_wr_pair[STAGES+1];
  logic [STAGES:0] lag_rd_step;
  logic [STAGES:0] lag_rd_ready;
  logic [ROW_W-1:0] lag_rd_row[STAGES+1];
  logic [PAIR_W-1:0] lag_rd_pair[STAGES+1];
  lag_word_t lag_rd_own[STAGES+1];
  flow_pair_t lag_rd_lower[STAGES+1];

  // Write the first buffer as the input join does
  assign lag_wr_en[0] = write && lag_wr_row[0] <= last_row && lag_claim_ok[0];
  assign lag_wr_data[0] = write_data;
  assign lag_claim_row[0] = lag_wr_row[0];
  assign lag_claim_pair[0] = lag_wr_pair[0];

  for (genvar k = 0; k <= STAGES; k++) begin : g_lag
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
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    logic [LANES-1:0] saturated;
    logic [ROW_W-1:0] out_row;
    logic [PAIR_W-1:0] out_pair;
    logic [SUM_W-1:0] update_sum;
    logic sum_done;
    logic saturated_seen;

    dof_sor_stage #(
        .SUMS(1'b0)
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
        .out_claim     (),
        .claim_row     (lag_claim_row[k+1]),
        .claim_pair    (lag_claim_pair[k+1]),
        .out_space     (lag_claim_ok[k+1]),
        .out_valid     (lag_wr_en[k+1]),
        .out_word      (lag_wr_data[k+1]),
        .out_saturated (saturated),
        .out_row       (out_row),
        .out_pair      (out_pair),
        .update_sum    (update_sum),
        .sum_done      (sum_done),
        .saturated_seen(saturated_seen)
    );
  end

  // Tie each stage's steps, claims and results together
  // These invariants make the row-lag properties inductive. A stage has claimed every position
  // before its last step, and each claim is either in its pipeline or written downstream. The
  // last claim was free downstream when made, and the downstream reader only moves on.
  for (genvar k = 0; k < STAGES; k++) begin : g_invariant
    logic started;
    logic tail_done;
    logic [ROW_W-1:0] previous_row;
    logic [PAIR_W-1:0] previous_pair;
    logic [INDEX_W-1:0] read_index;
    logic [INDEX_W-1:0] previous_index;
    logic [INDEX_W-1:0] written_index;
    logic [INDEX_W-1:0] claims;
    logic [INDEX_W-1:0] in_flight;
    logic [INDEX_W-1:0] reuse_index;
    logic [17:0] pipe;

    assign started = g_stage[k].u_stage.started;
    assign tail_done = g_stage[k].u_stage.tail_done;
    assign previous_row = g_stage[k].u_stage.previous.row;
    assign previous_pair = g_stage[k].u_stage.previous.pair;
    assign pipe = g_stage[k].u_stage.g_lane[0].u_pe.valid_pipe;
    assign read_index = raster(level, lag_rd_row[k], lag_rd_pair[k]);
    assign previous_index = raster(level, previous_row, previous_pair);
    assign written_index = raster(level, lag_wr_row[k+1], lag_wr_pair[k+1]);
    assign claims = tail_done ? read_index : (started ? read_index - INDEX_W'(1) : '0);
    assign reuse_index = raster(level, lag_rd_row[k+1] + ROW_W'(LAG_SLOTS), lag_rd_pair[k+1]);

    always_comb begin
      in_flight = INDEX_W'(g_stage[k].u_stage.compute_q1) + INDEX_W'(g_stage[k].u_stage.compute_q2);
      for (int i = 0; i < 18; i++) begin
        in_flight = in_flight + INDEX_W'(pipe[i]);
      end
    end

    assert property (@(posedge clk) !(reset_seen && rst_n) ||
                     pipe == g_stage[k].u_stage.g_lane[1].u_pe.valid_pipe);
    assert property (@(posedge clk) !(reset_seen && rst_n) || claims == written_index + in_flight);
    assert property (@(posedge clk) !(reset_seen && rst_n) ||
                     (g_stage[k].u_stage.out_row == lag_wr_row[k+1] &&
                      g_stage[k].u_stage.out_pair == lag_wr_pair[k+1]));
    assert property (@(posedge clk) !(reset_seen && rst_n) || started || (read_index == '0 && !tail_done));
    assert property (@(posedge clk) !(reset_seen && rst_n) || !tail_done ||
                     (lag_rd_row[k] == last_row + ROW_W'(1) && lag_rd_pair[k] == '0));
    assert property (@(posedge clk) !(reset_seen && rst_n) || !started ||
                     previous_index + INDEX_W'(!tail_done) == read_index);
    assert property (@(posedge clk) !(reset_seen && rst_n) ||
                     (previous_pair <= last_pair && previous_row <= last_row + ROW_W'(1) &&
                      (previous_row <= last_row || previous_pair == '0)));
    assert property (@(posedge clk) !(reset_seen && rst_n) || claims == '0 ||
                     reuse_index > claims - INDEX_W'(1));
  end

  // Drain the last buffer when told
  assign lag_rd_step[STAGES] = step && lag_rd_ready[STAGES];

  // Reach the first read of a stage's own previous row
  cover property (@(posedge clk) reset_seen && rst_n && lag_rd_step[0] && lag_rd_row[0] == ROW_W'(1));

endmodule
