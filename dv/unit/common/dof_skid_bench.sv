// Skid buffer under test with its agent

module dof_skid_bench #(
    parameter int unsigned WIDTH = 16,
    parameter string NAME = "skid"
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

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  dof_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  dof_stream_agent #(
      .WIDTH(WIDTH),
      .CAPACITY(2),
      .COUNT_WIDTH(1),
      .HAS_COUNT(1'b0),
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
      .count        (1'b0)
  );

endmodule
