// Single-port RAM checker

module dof_sp_ram_chk #(
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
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

  // Check control
  assert property (@(posedge clk) armed |-> !$isunknown(en))
  else $error("dof_sp_ram: en unknown");

  assert property (@(posedge clk) armed && en |-> !$isunknown({we, addr}))
  else $error("dof_sp_ram: we or addr unknown while enabled");

  assert property (@(posedge clk) armed && en |-> 32'(addr) < DEPTH)
  else $error("dof_sp_ram: address %0d out of range %0d", addr, DEPTH);

endmodule
