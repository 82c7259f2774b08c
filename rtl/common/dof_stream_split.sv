// Stream demultiplexer

module dof_stream_split (
    input logic sel,

    dof_stream_if.dst in,
    dof_stream_if.src out0,
    dof_stream_if.src out1
);

  // Steer the stream by the select
  // The select must not change while a beat is offered.
  assign out0.valid = in.valid && !sel;
  assign out1.valid = in.valid && sel;
  assign out0.data  = in.data;
  assign out1.data  = in.data;
  assign in.ready   = sel ? out1.ready : out0.ready;

endmodule
