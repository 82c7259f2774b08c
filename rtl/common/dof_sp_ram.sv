// Single-port RAM wrapper

module dof_sp_ram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Access the array
  // A write also loads rdata with the old word at its address, as the macro does. rdata holds
  // while en is low.
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        memory[addr] <= wdata;
      end
      rdata <= memory[addr];
    end
  end

endmodule
