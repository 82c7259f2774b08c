// SOR row-lag buffer formal harness

module dof_sor_lag_formal
  import dof_pkg::*;
  import dof_sor_pkg::*;
#(
    parameter int unsigned MAX_LAST_PAIR = MAX_PAIRS - 1,
    parameter int unsigned MAX_LAST_ROW  = TILE_H - 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic      [PAIR_W-1:0] next_last_pair,
    input logic      [ ROW_W-1:0] next_last_row,
    input logic                   write,
    input lag_word_t              write_data,
    input logic                   step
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

  // Latch the geometry with each clear
  logic [PAIR_W-1:0] last_pair;
  logic [ ROW_W-1:0] last_row;

  assume property (@(posedge clk) 32'(next_last_pair) <= MAX_LAST_PAIR);
  assume property (@(posedge clk) 32'(next_last_row) <= MAX_LAST_ROW);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_pair <= next_last_pair;
      last_row  <= next_last_row;
    end
  end

  assert property (@(posedge clk) !(reset_seen && rst_n) ||
                  (32'(last_pair) <= MAX_LAST_PAIR && 32'(last_row) <= MAX_LAST_ROW));

  // Write and read as the first buffer of the cascade
  logic claim_ok;
  logic wr_en;
  logic rd_step;
  logic rd_ready;
  logic [ROW_W-1:0] wr_row;
  logic [PAIR_W-1:0] wr_pair;
  logic [ROW_W-1:0] rd_row;
  logic [PAIR_W-1:0] rd_pair;
  lag_word_t rd_own;
  flow_pair_t rd_lower;

  assign wr_en   = write && wr_row <= last_row && claim_ok;
  assign rd_step = step && rd_ready;

  dof_sor_lag u_lag (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .last_pair (last_pair),
      .last_row  (last_row),
      .wr_en     (wr_en),
      .wr_data   (write_data),
      .claim_row (wr_row),
      .claim_pair(wr_pair),
      .claim_ok  (claim_ok),
      .wr_row    (wr_row),
      .wr_pair   (wr_pair),
      .rd_step   (rd_step),
      .rd_ready  (rd_ready),
      .rd_row    (rd_row),
      .rd_pair   (rd_pair),
      .rd_own    (rd_own),
      .rd_lower  (rd_lower)
  );

  // Reach the end of a pass
  cover property (@(posedge clk) reset_seen && rst_n && rd_row == last_row + ROW_W'(1) &&
                  last_row >= ROW_W'(3));

endmodule
