// Scheduler and flow source checker

module dof_lvl_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic lvl_idle,

    // Bank hand-over
    input logic bank_valid,
    input logic bank_ready,
    input logic bank_offered,
    input logic release_valid,
    input logic release_bank,

    // Pass control
    input logic            pass_start,
    input logic      [1:0] pass_level,
    input logic            pass_bank,
    input flow_src_e       pass_source,
    input logic            sum_valid,
    input logic            sink_done,

    // Flow source
    input logic                        req_valid,
    input logic                        req_ready,
    input logic                        req_we,
    input logic       [REC_ADDR_W-1:0] req_addr,
    input logic                        rsp_valid,
    input logic                        flow_valid,
    input logic                        flow_ready,
    input flow_beat_t                  flow_data,

    // Rows and drain
    input row_owner_e [TILE_H-1:0] owner,
    input logic                    solver_release,
    input logic                    desc_valid,
    input logic                    desc_ready,
    input tile_desc_t              desc_data
);

  localparam int unsigned ROW_WORDS = TILE_W / REC_WORD_PX;
  localparam int unsigned WORD_W = $clog2(ROW_WORDS);
  localparam int unsigned PAIRS = TILE_W / LANES;

  logic [1:0] banks_held;
  logic pass_open;
  logic sums_seen;
  logic sink_seen;
  logic rows_released;
  logic flow_done;
  int outstanding;
  int read_index;
  int beat_row;
  int beat_pair;
  int level_rows;
  int level_pairs;
  logic [ROW_W-1:0] request_row;
  logic all_solver;

  assign request_row = req_addr[REC_ADDR_W-1:WORD_W];
  assign level_rows  = int'(TILE_H) >> pass_level;
  assign level_pairs = int'(PAIRS) >> pass_level;

  always_comb begin
    all_solver = 1'b1;
    for (int row = 0; row < int'(TILE_H); row++) begin
      if (owner[row] != ROW_OWN_SOLVER) begin
        all_solver = 1'b0;
      end
    end
  end

  // Track banks, passes, reads and beats
  always @(posedge clk) begin
    if (!rst_n) begin
      banks_held <= '0;
      pass_open <= 1'b0;
      sums_seen <= 1'b0;
      sink_seen <= 1'b0;
      rows_released <= 1'b0;
      flow_done <= 1'b0;
      outstanding <= 0;
      read_index <= 0;
      beat_row <= 0;
      beat_pair <= 0;
    end else begin
      if (bank_valid && bank_ready) begin
        banks_held[bank_offered] <= 1'b1;
      end
      if (release_valid) begin
        banks_held[release_bank] <= 1'b0;
      end

      if (sum_valid) begin
        sums_seen <= 1'b1;
      end
      if (sink_done) begin
        sink_seen <= 1'b1;
      end
      if ((sums_seen || sum_valid) && (sink_seen || sink_done)) begin
        pass_open <= 1'b0;
      end
      if (pass_start) begin
        pass_open  <= 1'b1;
        sums_seen  <= 1'b0;
        sink_seen  <= 1'b0;
        flow_done  <= 1'b0;
        read_index <= 0;
        beat_row   <= 0;
        beat_pair  <= 0;
      end
      if (abort) begin
        pass_open <= 1'b0;
      end

      if (flow_valid && flow_ready) begin
        if (beat_pair == level_pairs - 1) begin
          beat_pair <= 0;
          beat_row  <= beat_row + 1;
          if (beat_row == level_rows - 1) begin
            flow_done <= 1'b1;
          end
        end else begin
          beat_pair <= beat_pair + 1;
        end
      end

      if (solver_release) begin
        rows_released <= 1'b1;
      end
      if (desc_valid && desc_ready) begin
        rows_released <= 1'b0;
      end

      outstanding <= outstanding + int'(req_valid && req_ready) - int'(rsp_valid);
      if (req_valid && req_ready) begin
        read_index <= read_index + 1;
      end
    end
  end

  // Check stream handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {flow_valid, desc_valid, req_valid}
  ))
  else $error("dof_lvl: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   flow_valid && !flow_ready |=> flow_valid && $stable(
      flow_data
  ))
  else $error("dof_lvl: flow beat withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_data
  ))
  else $error("dof_lvl: drain descriptor withdrawn or changed while stalled");

  // Check the bank hand-over
  assert property (@(posedge clk) disable iff (!rst_n) bank_valid && bank_ready |-> banks_held == '0)
  else $error("dof_lvl: bank %0d taken while another is held", bank_offered);

  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> banks_held[release_bank])
  else $error("dof_lvl: bank %0d released but not held", release_bank);

  // Check pass sequencing
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !pass_open && !abort)
  else $error("dof_lvl: pass started before the previous pass completed");

  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> banks_held[pass_bank])
  else $error("dof_lvl: pass started on bank %0d, which is not held", pass_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (sum_valid || sink_done) && !abort |-> pass_open)
  else $error("dof_lvl: pass report with no pass running");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_valid && !abort && pass_level == 2'd0 |-> flow_done)
  else $error("dof_lvl: pass ended before its flow was sent");

  assert property (@(posedge clk) disable iff (!rst_n)
                   flow_valid |-> flow_data.row == ROW_W'(beat_row) &&
                   flow_data.col == COL_W'(2 * beat_pair) && !flow_done)
  else
    $error(
        "dof_lvl: flow beat row %0d column %0d, expected row %0d pair %0d",
        flow_data.row,
        flow_data.col,
        beat_row,
        beat_pair
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   flow_valid |-> flow_data.eol == (int'(flow_data.col) == 2 * level_pairs - 2) &&
                   flow_data.eop == (flow_data.eol && int'(flow_data.row) == level_rows - 1))
  else $error("dof_lvl: flow eol or eop out of place");

  // Check record-row ownership
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid |-> !req_we && owner[request_row] == ROW_OWN_SOLVER)
  else $error("dof_lvl: record row %0d read while not owned by the solver", request_row);

  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid |-> int'(req_addr) == read_index && read_index < int'(REC_WORDS) &&
                   (pass_source == SRC_PRIOR || pass_source == SRC_ARRAY))
  else $error("dof_lvl: record word %0d read, expected word %0d", req_addr, read_index);

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding > 0)
  else $error("dof_lvl: record answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
                   solver_release |-> !pass_open && all_solver && banks_held != '0)
  else $error("dof_lvl: rows handed over with a pass open or a row not owned by the solver");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      desc_valid
  ) |-> rows_released || solver_release)
  else $error("dof_lvl: tile sent to the drain before its rows were handed over");

  // Check idle
  assert property (@(posedge clk) disable iff (!rst_n)
                   lvl_idle |-> !flow_valid && !desc_valid && !req_valid && outstanding == 0 &&
                   banks_held == '0)
  else $error("dof_lvl: idle with work in flight");

endmodule
