// Row address steps

module dof_out_address
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic [AXI_ADDR_W-1:0] base,
    input logic [  STRIDE_W-1:0] stride,
    input logic [     DIM_W-1:0] row,
    input logic [     DIM_W-1:0] col,

    input  logic                  place,
    input  logic                  step,
    output logic [AXI_ADDR_W-1:0] address,
    output logic                  ready
);

  localparam int unsigned ADD_LOW_W = 24;
  localparam int unsigned ADD_HIGH_W = AXI_ADDR_W - ADD_LOW_W;
  localparam int unsigned STRIDE_LOW_W = 16;
  localparam int unsigned STRIDE_HIGH_W = STRIDE_W - STRIDE_LOW_W;
  localparam int unsigned LOW_PRODUCT_W = DIM_W + STRIDE_LOW_W;
  localparam int unsigned HIGH_PRODUCT_W = DIM_W + STRIDE_HIGH_W;

  // Terms added to the address, one per add
  typedef enum logic [1:0] {
    TERM_ROW_LOW,
    TERM_ROW_HIGH,
    TERM_COLUMN,
    TERM_STRIDE
  } term_e;

  term_e                      term;
  logic                       busy;
  logic                       high_half;
  logic  [ LOW_PRODUCT_W-1:0] low_product;
  logic  [HIGH_PRODUCT_W-1:0] high_product;
  logic  [         DIM_W-1:0] column;
  logic  [    AXI_ADDR_W-1:0] addend;
  logic                       add_carry;
  logic  [       ADD_LOW_W:0] add_low_sum;

  // Pick the term of the current add
  always_comb begin
    unique case (term)
      TERM_ROW_LOW:  addend = AXI_ADDR_W'(low_product);
      TERM_ROW_HIGH: addend = AXI_ADDR_W'(high_product) << STRIDE_LOW_W;
      TERM_COLUMN:   addend = AXI_ADDR_W'(column) << 3;
      TERM_STRIDE:   addend = AXI_ADDR_W'(stride);
    endcase
  end

  assign add_low_sum = {1'b0, address[ADD_LOW_W-1:0]} + {1'b0, addend[ADD_LOW_W-1:0]};

  // Add each term in two halves, low then high, to keep each step within one 32-bit add
  // The row offset is split into two products of at most 16 by 16 bits, each added on its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term <= TERM_ROW_LOW;
      busy <= 1'b0;
      high_half <= 1'b0;
      low_product <= '0;
      high_product <= '0;
      column <= '0;
      address <= '0;
      add_carry <= 1'b0;
    end else begin
      if (place) begin
        low_product <= LOW_PRODUCT_W'(row) * LOW_PRODUCT_W'(stride[STRIDE_LOW_W-1:0]);
        high_product <= HIGH_PRODUCT_W'(row) * HIGH_PRODUCT_W'(stride[STRIDE_W-1:STRIDE_LOW_W]);
        column <= col;
        address <= base;
        term <= TERM_ROW_LOW;
        busy <= 1'b1;
        high_half <= 1'b0;
      end else if (step) begin
        term <= TERM_STRIDE;
        busy <= 1'b1;
        high_half <= 1'b0;
      end else if (busy && !high_half) begin
        address[ADD_LOW_W-1:0] <= add_low_sum[ADD_LOW_W-1:0];
        add_carry <= add_low_sum[ADD_LOW_W];
        high_half <= 1'b1;
      end else if (busy) begin
        address[AXI_ADDR_W-1:ADD_LOW_W] <= address[AXI_ADDR_W-1:ADD_LOW_W] +
            addend[AXI_ADDR_W-1:ADD_LOW_W] + ADD_HIGH_W'(add_carry);
        high_half <= 1'b0;
        if (term == TERM_ROW_LOW) begin
          term <= TERM_ROW_HIGH;
        end else if (term == TERM_ROW_HIGH) begin
          term <= TERM_COLUMN;
        end else begin
          busy <= 1'b0;
        end
      end

      // Drop a step in flight on abort
      if (abort) begin
        busy <= 1'b0;
      end
    end
  end

  assign ready = !busy;

`ifndef SYNTHESIS
  // Check that no add is cut short
  assert property (@(posedge clk) disable iff (!rst_n) place || step |-> ready)
  else $error("dof_out_address: new address requested while an add is in flight");
`endif

endmodule
