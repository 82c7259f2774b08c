// SOR row-lag buffer properties

module dof_sor_lag_props
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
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

  // Derive the compared positions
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

  // Read only written rows
  assert property (@(posedge clk) !rst_n || !reading || read_written);

  // Write only over rows read for the last time
  assert property (@(posedge clk) !rst_n || !wr_en || (write_free && wr_row <= last_row));

  // Keep slots and positions consistent
  assert property (@(posedge clk) !rst_n || (slots_in_range && slots_agree));
  assert property (@(posedge clk) !rst_n || (positions_in_range && row_gap <= (ROW_W + 1)'(LAG_SLOTS)));
  assert property (@(posedge clk) !rst_n || ((wr_row <= last_row || wr_pair == '0) &&
                                             (rd_row <= last_row || rd_pair == '0)));

endmodule
