// FIFO under test with its agent

module dof_fifo_bench #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    parameter string NAME = "fifo"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned valid_percent,
    input  int unsigned ready_percent,
    input  logic        produce,
    input  logic        clear,
    output int unsigned pushes,
    output int unsigned pops,
    output int unsigned errors,
    output int unsigned max_occupancy,
    output int unsigned occupancy
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  dof_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  dof_stream_agent #(
      .WIDTH(WIDTH),
      .CAPACITY(DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH),
      .HAS_COUNT(1'b1),
      .NAME(NAME)
  ) u_agent (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .produce      (produce),
      .clear        (clear),
      .pushes       (pushes),
      .pops         (pops),
      .errors       (errors),
      .max_occupancy(max_occupancy),
      .occupancy    (occupancy),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .count        (count)
  );

endmodule
