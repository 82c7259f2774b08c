// One-read one-write register file checker

module dof_rf_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr
);

  logic armed;

  // Arm after the first edge
  // The wrapper has no reset, and control from a synchronous reset is only known after the first
  // clock edge, so the checks start on the second edge.
  initial begin
    armed = 1'b0;
    @(posedge clk);
    armed <= 1'b1;
  end

  // Check write port
  assert property (@(posedge clk) armed |-> !$isunknown(we))
  else $error("dof_rf_1r1w: we unknown");

  assert property (@(posedge clk) armed && we |-> !$isunknown(waddr))
  else $error("dof_rf_1r1w: waddr unknown while writing");

  assert property (@(posedge clk) armed && we |-> 32'(waddr) < DEPTH)
  else $error("dof_rf_1r1w: write address %0d out of range %0d", waddr, DEPTH);

  // Check read port
  assert property (@(posedge clk) armed |-> !$isunknown(re))
  else $error("dof_rf_1r1w: re unknown");

  assert property (@(posedge clk) armed && re |-> !$isunknown(raddr))
  else $error("dof_rf_1r1w: raddr unknown while reading");

  assert property (@(posedge clk) armed && re |-> 32'(raddr) < DEPTH)
  else $error("dof_rf_1r1w: read address %0d out of range %0d", raddr, DEPTH);

endmodule
