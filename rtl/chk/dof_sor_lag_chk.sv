// SOR row-lag buffer checker

module dof_sor_lag_chk
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic [PAIR_W-1:0] last_pair,
    input logic [ ROW_W-1:0] last_row,
    input logic              wr_en,
    input logic [ ROW_W-1:0] wr_row,
    input logic [PAIR_W-1:0] wr_pair,
    input logic [SLOT_W-1:0] wr_slot,
    input logic              rd_step,
    input logic [ ROW_W-1:0] rd_row,
    input logic [PAIR_W-1:0] rd_pair,
    input logic [SLOT_W-1:0] rd_slot,
    input logic [SLOT_W-1:0] rd_slot_next
);

  // Derive the positions the invariants compare
  logic             reading;
  logic [ROW_W-1:0] read_need_row;
  logic             read_written;
  logic [  ROW_W:0] slot_reuse_row;
  logic             write_free;
  logic [  ROW_W:0] row_gap;
  logic             slots_in_range;
  logic             slots_agree;
  logic             positions_in_range;

  assign reading = rd_step && rd_row <= last_row;
  assign read_need_row = (rd_row == last_row) ? rd_row : rd_row + ROW_W'(1);
  assign read_written = {wr_row, wr_pair} > {read_need_row, rd_pair};
  assign slot_reuse_row = (ROW_W + 1)'(rd_row) + (ROW_W + 1)'(LAG_SLOTS);
  assign write_free = {slot_reuse_row, rd_pair} > {1'b0, wr_row, wr_pair};
  assign row_gap = (ROW_W + 1)'(wr_row) - (ROW_W + 1)'(rd_row);
  assign slots_in_range = wr_slot < SLOT_W'(LAG_SLOTS) && rd_slot < SLOT_W'(LAG_SLOTS) &&
      rd_slot_next == next_slot(
      rd_slot
  );
  assign slots_agree = (row_gap == '0 && wr_slot == rd_slot) ||
      (row_gap == (ROW_W + 1)'(1) && wr_slot == next_slot(
      rd_slot
  )) || (row_gap == (ROW_W + 1)'(2) && wr_slot == next_slot(
      next_slot(rd_slot)
  )) || (row_gap == (ROW_W + 1)'(3) && wr_slot == rd_slot);
  assign positions_in_range = wr_pair <= last_pair && rd_pair <= last_pair &&
      wr_row <= last_row + ROW_W'(1) && rd_row <= last_row + ROW_W'(1) &&
      {rd_row, rd_pair} <= {wr_row, wr_pair};

  // Invariants in single-expression form
  // No stage reads a row its upstream stage has not written
  f_read_written :
  assert property (@(posedge clk) !rst_n || !reading || read_written);

  // No stage overwrites a row still needed downstream
  f_write_free :
  assert property (@(posedge clk) !rst_n || !wr_en || (write_free && wr_row <= last_row));

  // Slot and position counters stay in range
  f_slots :
  assert property (@(posedge clk) !rst_n || (slots_in_range && slots_agree));

  f_positions :
  assert property (@(posedge clk) !rst_n || (positions_in_range &&
                   row_gap <= (ROW_W + 1)'(LAG_SLOTS)));

  // A position past the last row is only ever the first pair of the row after it
  f_row_end :
  assert property (@(posedge clk) !rst_n || ((wr_row <= last_row || wr_pair == '0) &&
                                             (rd_row <= last_row || rd_pair == '0)));

`ifndef FORMAL
  // Invariants, concurrent form
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) reading |-> read_written)
  else $error("dof_sor_lag: read of row %0d pair %0d before it was written", rd_row, rd_pair);

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> write_free)
  else $error("dof_sor_lag: write of row %0d pair %0d over a pair not yet read", wr_row, wr_pair);

  a_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_row <= last_row)
  else $error("dof_sor_lag: write past the last row");

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_in_range && slots_agree)
  else
    $error(
        "dof_sor_lag: slots %0d %0d %0d for rows %0d %0d",
        wr_slot,
        rd_slot,
        rd_slot_next,
        wr_row,
        rd_row
    );

  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n)
                   positions_in_range && row_gap <= (ROW_W + 1)'(LAG_SLOTS))
  else
    $error(
        "dof_sor_lag: write row %0d pair %0d, read row %0d pair %0d",
        wr_row,
        wr_pair,
        rd_row,
        rd_pair
    );
`endif

  logic unused_clear;
  assign unused_clear = clear;

endmodule
