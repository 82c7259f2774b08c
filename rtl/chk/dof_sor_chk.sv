// SOR cascade checker

module dof_sor_chk
  import dof_pkg::*;
  import dof_sor_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH   = 32,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         abort,
    input logic                         from_prop,
    input logic                         pass_start,
    input logic                         sum_valid,
    input logic                         meas_valid,
    input logic                         sor_idle,
    input logic                         grad_valid,
    input logic                         grad_ready,
    input grad_beat_t                   grad_data,
    input logic                         flow_valid,
    input logic                         flow_ready,
    input flow_beat_t                   flow_data,
    input logic                         out_valid,
    input logic                         out_ready,
    input sor_beat_t                    out_data,
    input logic                         active,
    input logic                         measure,
    input logic                         input_join,
    input logic                         measure_join,
    input logic       [      ROW_W-1:0] measure_row,
    input logic       [     PAIR_W-1:0] measure_pair,
    input grad_beat_t                   grad_beat,
    input flow_beat_t                   flow_beat,
    input logic       [      ROW_W-1:0] join_row,
    input logic       [     PAIR_W-1:0] join_pair,
    input logic       [     PAIR_W-1:0] last_pair,
    input logic       [      ROW_W-1:0] last_row,
    input logic                         last_valid,
    input logic                         out_fifo_ready,
    input logic       [OUT_COUNT_W-1:0] out_credits,
    input logic       [OUT_COUNT_W-1:0] out_fifo_count
);

  // Derive the conditions the checks compare
  logic unused_beat_bits;
  logic join_aligned;
  logic join_marks;
  logic measure_aligned;
  logic measure_marks;
  logic credits_in_range;
  logic in_reset_q;
  logic armed;
  logic abort_q;
  logic grad_wait_q;
  logic flow_wait_q;
  logic out_wait_q;
  logic sum_valid_q;
  logic meas_valid_q;
  grad_beat_t grad_data_q;
  flow_beat_t flow_data_q;
  sor_beat_t out_data_q;

  assign unused_beat_bits = ^{grad_beat.g, grad_beat.prop, grad_beat.eop, flow_beat.f, flow_beat.eol};
  assign join_aligned = (from_prop || (grad_beat.row == flow_beat.row && grad_beat.col == flow_beat.col)) &&
      grad_beat.row == join_row && grad_beat.col == {join_pair, 1'b0};
  assign join_marks = grad_beat.eol == (join_pair == last_pair) &&
      (from_prop ? grad_beat.eop : flow_beat.eop) == (join_pair == last_pair && join_row == last_row);
  assign measure_aligned = grad_beat.row == flow_beat.row && grad_beat.col == flow_beat.col &&
      grad_beat.row == measure_row && grad_beat.col == {measure_pair, 1'b0};
  assign measure_marks = grad_beat.eol == (measure_pair == last_pair) &&
      flow_beat.eop == (measure_pair == last_pair && measure_row == last_row);
  assign credits_in_range = 32'(out_credits) + 32'(out_fifo_count) <= OUT_DEPTH;

  // Arm the reset check after the first edge, since the previous cycle is unknown before it
  initial begin
    armed = 1'b0;
    @(posedge clk);
    armed <= 1'b1;
  end

  // Keep the previous cycle for the handshake checks
  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
    abort_q <= abort;
    grad_wait_q <= rst_n && grad_valid && !grad_ready;
    flow_wait_q <= rst_n && flow_valid && !flow_ready;
    out_wait_q <= rst_n && out_valid && !out_ready;
    sum_valid_q <= rst_n && sum_valid;
    meas_valid_q <= rst_n && meas_valid;
    grad_data_q <= grad_data;
    flow_data_q <= flow_data;
    out_data_q <= out_data;
  end

  // Checks in single-expression form
  // An abort may withdraw beats, so the hold checks skip the cycles around it.
  f_grad_hold :
  assert property (@(posedge clk) !(rst_n && !abort && !abort_q && grad_wait_q) ||
                   (grad_valid && grad_data == grad_data_q));

  f_flow_hold :
  assert property (@(posedge clk) !(rst_n && !abort && !abort_q && flow_wait_q) ||
                   (flow_valid && flow_data == flow_data_q));

  f_out_hold :
  assert property (@(posedge clk) !(rst_n && !abort && !abort_q && out_wait_q) ||
                   (out_valid && out_data == out_data_q));

  f_reset_quiet :
  assert property (@(posedge clk) !armed || !in_reset_q || (!grad_ready && !flow_ready && !out_valid));

  f_join :
  assert property (@(posedge clk) !rst_n || !input_join || (join_aligned && join_marks));

  f_out_space :
  assert property (@(posedge clk) !rst_n || !last_valid || out_fifo_ready);

  f_credits :
  assert property (@(posedge clk) !rst_n || abort || credits_in_range);

  f_sum_pulse :
  assert property (@(posedge clk) !(rst_n && sum_valid_q) || !sum_valid);

  f_sum_after_pass :
  assert property (@(posedge clk) !rst_n || !sum_valid || !active);

  f_measure_join :
  assert property (@(posedge clk) !rst_n || !measure_join || (measure_aligned && measure_marks));

  f_measure_quiet :
  assert property (@(posedge clk) !rst_n || !measure || (!out_valid && !last_valid && !input_join));

  f_meas_pulse :
  assert property (@(posedge clk) !(rst_n && meas_valid_q) || !meas_valid);

  f_meas_after_pass :
  assert property (@(posedge clk) !rst_n || !meas_valid || (!active && measure && !sum_valid));

  f_sum_not_measure :
  assert property (@(posedge clk) !rst_n || !sum_valid || !measure);

  f_idle :
  assert property (@(posedge clk) !rst_n || !sor_idle || (!out_valid && !active));

  f_start_idle :
  assert property (@(posedge clk) !rst_n || !pass_start || !active);

`ifndef FORMAL
  // Checks, concurrent form
  a_grad_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   grad_valid && !grad_ready |=> grad_valid && $stable(
      grad_data
  ))
  else $error("dof_sor: grad beat withdrawn or changed before it was taken");

  a_flow_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   flow_valid && !flow_ready |=> flow_valid && $stable(
      flow_data
  ))
  else $error("dof_sor: flow beat withdrawn or changed before it was taken");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("dof_sor: output beat withdrawn or changed before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !grad_ready && !flow_ready && !out_valid)
  else $error("dof_sor: handshake active after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, grad_ready, flow_ready, sum_valid, meas_valid, sor_idle}
  ))
  else $error("dof_sor: handshake unknown");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("dof_sor: output beat unknown");

  a_join :
  assert property (@(posedge clk) disable iff (!rst_n) input_join |-> join_aligned && join_marks)
  else
    $error(
        "dof_sor: grad row %0d col %0d and flow row %0d col %0d joined at row %0d pair %0d",
        grad_beat.row,
        grad_beat.col,
        flow_beat.row,
        flow_beat.col,
        join_row,
        join_pair
    );

  a_out_space :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid |-> out_fifo_ready)
  else $error("dof_sor: output buffer overrun");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n || abort) credits_in_range)
  else $error("dof_sor: %0d credits with %0d beats held", out_credits, out_fifo_count);

  a_sum_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |=> !sum_valid)
  else $error("dof_sor: sum_valid longer than one cycle");

  a_sum_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> !active)
  else $error("dof_sor: sum_valid while the pass runs");

  a_measure_join :
  assert property (@(posedge clk) disable iff (!rst_n)
                   measure_join |-> measure_aligned && measure_marks)
  else
    $error(
        "dof_sor: measured grad row %0d col %0d and flow row %0d col %0d at row %0d pair %0d",
        grad_beat.row,
        grad_beat.col,
        flow_beat.row,
        flow_beat.col,
        measure_row,
        measure_pair
    );

  a_measure_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   measure |-> !out_valid && !last_valid && !input_join)
  else $error("dof_sor: cascade output during a measurement pass");

  a_meas_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |=> !meas_valid)
  else $error("dof_sor: meas_valid longer than one cycle");

  a_meas_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
                   meas_valid |-> !active && measure && !sum_valid)
  else $error("dof_sor: meas_valid while a pass runs or after an iteration pass");

  a_sum_not_measure :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> !measure)
  else $error("dof_sor: update sums after a measurement pass");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sor_idle |-> !out_valid && !active)
  else $error("dof_sor: idle with work in flight");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !active)
  else $error("dof_sor: pass started while the previous pass runs");
`endif

  // Cover the passes that start from the propagation flow and the measurement
  cov_sor_start_from_prop :
  cover property (@(posedge clk) disable iff (!rst_n || abort) grad_valid && grad_ready && from_prop);

  cov_sor_measure_result :
  cover property (@(posedge clk) disable iff (!rst_n || abort) meas_valid);

endmodule
