// One-read one-write register file wrapper

module dof_rf_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (we) begin
      memory[waddr] <= wdata;
    end
  end

  // Read port
  // A read of the address written in the same cycle returns the old word. rdata holds while re is
  // low.
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= memory[raddr];
    end
  end

endmodule
