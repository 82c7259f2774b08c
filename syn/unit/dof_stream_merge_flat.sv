// Gradient stream merge with flat ports

module dof_stream_merge_flat
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sel,

    input  logic       in0_valid,
    output logic       in0_ready,
    input  grad_beat_t in0_data,

    input  logic       in1_valid,
    output logic       in1_ready,
    input  grad_beat_t in1_data,

    output logic       out_valid,
    input  logic       out_ready,
    output grad_beat_t out_data
);

  dof_stream_if #(
      .T(grad_beat_t)
  ) in0 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) in1 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(grad_beat_t)
  ) out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the ports
  assign in0.valid = in0_valid;
  assign in0.data  = in0_data;
  assign in0_ready = in0.ready;
  assign in1.valid = in1_valid;
  assign in1.data  = in1_data;
  assign in1_ready = in1.ready;
  assign out_valid = out.valid;
  assign out_data  = out.data;
  assign out.ready = out_ready;

  dof_stream_merge u_merge (
      .sel(sel),
      .in0(in0.dst),
      .in1(in1.dst),
      .out(out.src)
  );

endmodule
