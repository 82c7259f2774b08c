// SOR output split with flat ports

module dof_stream_split_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sel,

    input  logic      in_valid,
    output logic      in_ready,
    input  sor_beat_t in_data,

    output logic      out0_valid,
    input  logic      out0_ready,
    output sor_beat_t out0_data,

    output logic      out1_valid,
    input  logic      out1_ready,
    output sor_beat_t out1_data
);

  dof_stream_if #(
      .T(sor_beat_t)
  ) in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(sor_beat_t)
  ) out0 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(sor_beat_t)
  ) out1 (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign in.valid = in_valid;
  assign in.data = in_data;
  assign in_ready = in.ready;
  assign out0_valid = out0.valid;
  assign out0_data = out0.data;
  assign out0.ready = out0_ready;
  assign out1_valid = out1.valid;
  assign out1_data = out1.data;
  assign out1.ready = out1_ready;

  dof_stream_split u_split (
      .sel (sel),
      .in  (in.dst),
      .out0(out0.src),
      .out1(out1.src)
  );

endmodule
