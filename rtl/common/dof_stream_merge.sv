// Stream multiplexer

module dof_stream_merge (
    input logic sel,

    dof_stream_if.dst in0,
    dof_stream_if.dst in1,
    dof_stream_if.src out
);

  // Pass the selected stream and hold the other
  // The select must not change while a beat is offered.
  assign out.valid = sel ? in1.valid : in0.valid;
  assign out.data  = sel ? in1.data : in0.data;
  assign in0.ready = out.ready && !sel;
  assign in1.ready = out.ready && sel;

endmodule
