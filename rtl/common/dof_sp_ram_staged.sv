// Single-port RAM with a registered request

module dof_sp_ram_staged #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  write,
    input logic [ADDR_WIDTH-1:0] write_addr,
    input logic [     WIDTH-1:0] write_data,
    input logic                  read,
    input logic [ADDR_WIDTH-1:0] read_addr,

    output logic [WIDTH-1:0] rdata
);

  logic en_q;
  logic we_q;
  logic [ADDR_WIDTH-1:0] addr_q;
  logic [WIDTH-1:0] wdata_q;

  // Register the request
  // The macro pins then hang on flops only, so the read answer follows read by two cycles. A
  // write wins over a read in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      we_q <= 1'b0;
    end else begin
      en_q <= write || read;
      we_q <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      addr_q  <= write_addr;
      wdata_q <= write_data;
    end else if (read) begin
      addr_q <= read_addr;
    end
  end

  dof_sp_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en_q),
      .we   (we_q),
      .addr (addr_q),
      .wdata(wdata_q),
      .rdata(rdata)
  );

endmodule
