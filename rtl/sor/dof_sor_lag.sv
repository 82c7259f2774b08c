// SOR row-lag buffer

module dof_sor_lag
  import dof_pkg::*;
  import dof_sor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [PAIR_W-1:0] last_pair,
    input logic [ ROW_W-1:0] last_row,

    // Write side
    input  logic                   wr_en,
    input  lag_word_t              wr_data,
    input  logic      [ ROW_W-1:0] claim_row,
    input  logic      [PAIR_W-1:0] claim_pair,
    output logic                   claim_ok,
    output logic      [ ROW_W-1:0] wr_row,
    output logic      [PAIR_W-1:0] wr_pair,

    // Read side
    input  logic                    rd_step,
    output logic                    rd_ready,
    output logic       [ ROW_W-1:0] rd_row,
    output logic       [PAIR_W-1:0] rd_pair,
    output lag_word_t               rd_own,
    output flow_pair_t              rd_lower
);

  localparam int unsigned WORD_W = $bits(lag_word_t);

  // Write position
  logic [SLOT_W-1:0] wr_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_row  <= '0;
      wr_pair <= '0;
      wr_slot <= '0;
    end else if (wr_en) begin
      if (wr_pair == last_pair) begin
        wr_pair <= '0;
        wr_row  <= wr_row + ROW_W'(1);
        wr_slot <= next_slot(wr_slot);
      end else begin
        wr_pair <= wr_pair + PAIR_W'(1);
      end
    end
  end

  // Read position
  logic [SLOT_W-1:0] rd_slot;
  logic [SLOT_W-1:0] rd_slot_next;
  logic rd_in_pass;
  logic rd_last_row;

  assign rd_in_pass  = rd_row <= last_row;
  assign rd_last_row = rd_row == last_row;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_row <= '0;
      rd_pair <= '0;
      rd_slot <= '0;
      rd_slot_next <= SLOT_W'(1);
    end else if (rd_step && rd_in_pass) begin
      if (rd_pair == last_pair) begin
        rd_pair <= '0;
        rd_row <= rd_row + ROW_W'(1);
        rd_slot <= rd_slot_next;
        rd_slot_next <= next_slot(rd_slot_next);
      end else begin
        rd_pair <= rd_pair + PAIR_W'(1);
      end
    end
  end

  // Check that the rows read are written
  // A read takes the pair from its own row and the pair below, which on the last row is the
  // row itself.
  logic [ROW_W-1:0] need_row;

  assign need_row = rd_last_row ? rd_row : rd_row + ROW_W'(1);
  assign rd_ready = rd_in_pass && ({wr_row, wr_pair} > {need_row, rd_pair});

  // Check that a claimed slot entry is free
  // Row r shares its slot with row r - 3, whose pair is free once the reader has stepped past it.
  logic [ROW_W:0] rd_row_reach;

  assign rd_row_reach = (ROW_W + 1)'(rd_row) + (ROW_W + 1)'(LAG_SLOTS);
  assign claim_ok = {rd_row_reach, rd_pair} > {1'b0, claim_row, claim_pair};

  // Slot memories
  logic [LAG_SLOTS-1:0] slot_we;
  logic [LAG_SLOTS-1:0] slot_re;
  logic [WORD_W-1:0] slot_rdata[LAG_SLOTS];
  logic [SLOT_W-1:0] own_slot_q;
  logic [SLOT_W-1:0] lower_slot_q;

  for (genvar slot = 0; slot < LAG_SLOTS; slot++) begin : g_slot
    assign slot_we[slot] = wr_en && wr_slot == SLOT_W'(slot);
    assign slot_re[slot] = rd_step && rd_in_pass &&
        (rd_slot == SLOT_W'(slot) || (rd_slot_next == SLOT_W'(slot) && !rd_last_row));

    dof_rf_1r1w #(
        .DEPTH(MAX_PAIRS),
        .WIDTH(WORD_W)
    ) u_slot (
        .clk  (clk),
        .we   (slot_we[slot]),
        .waddr(wr_pair),
        .wdata(wr_data),
        .re   (slot_re[slot]),
        .raddr(rd_pair),
        .rdata(slot_rdata[slot])
    );
  end

  // Select read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_slot_q   <= '0;
      lower_slot_q <= SLOT_W'(1);
    end else if (rd_step) begin
      own_slot_q   <= rd_slot;
      lower_slot_q <= rd_slot_next;
    end
  end

  assign rd_own   = lag_word_t'(slot_rdata[own_slot_q]);
  assign rd_lower = flow_pair_t'(slot_rdata[lower_slot_q][$bits(flow_pair_t)-1:0]);

endmodule
