// Skid buffer checker

module dof_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int CAPACITY = 2;

  logic [WIDTH-1:0] model[$];
  int model_count;
  logic [WIDTH-1:0] model_front;
  logic after_reset;
  logic stalled;

  assign stalled = out_valid && !out_ready;

  // Track accepted entries
  always @(posedge clk) begin
    after_reset <= !rst_n;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid && out_ready && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
    model_count <= model.size();
    model_front <= (model.size() != 0) ? model[0] : '0;
  end

  // Check reset
  assert property (@(posedge clk) !rst_n |=> !in_ready && !out_valid)
  else $error("dof_skid: handshake not cleared by reset");

  // Check control
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("dof_skid: in_valid or out_ready unknown");

  // Check occupancy
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= CAPACITY)
  else $error("dof_skid: %0d entries held", model_count);

  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> model_count < CAPACITY)
  else $error("dof_skid: push accepted while full");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !after_reset && model_count < CAPACITY |-> in_ready)
  else $error("dof_skid: push refused while not full");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count != 0))
  else $error("dof_skid: out_valid %0d with %0d entries", out_valid, model_count);

  // Check output order and stability
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_front)
  else $error("dof_skid: out_data %0h, expected %0h", out_data, model_front);

  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid)
  else $error("dof_skid: out_valid dropped before out_ready");

  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(out_data))
  else $error("dof_skid: out_data changed while stalled");

endmodule
