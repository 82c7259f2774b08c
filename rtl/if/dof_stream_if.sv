// Valid/ready stream

interface dof_stream_if #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n
);
  logic valid;
  logic ready;
  T     data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);
endinterface
