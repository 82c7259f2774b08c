// Synchronous FIFO checker

module dof_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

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
  assert property (@(posedge clk) !rst_n |=> !in_ready && !out_valid && count == '0)
  else $error("dof_fifo: handshake or count not cleared by reset");

  // Check control
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("dof_fifo: in_valid or out_ready unknown");

  // Check occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("dof_fifo: count %0d above depth %0d", count, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_count)
  else $error("dof_fifo: count %0d, expected %0d", count, model_count);

  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> model_count < int'(DEPTH))
  else $error("dof_fifo: push accepted while full");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !after_reset && model_count < int'(DEPTH) |-> in_ready)
  else $error("dof_fifo: push refused while not full");

  // A buffer held in a macro shows its head two cycles after the push.
  if (DEPTH * WIDTH > 4096 && DEPTH > 4) begin : g_ram_head
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> model_count != 0)
    else $error("dof_fifo: out_valid with no entry");

    assert property (@(posedge clk) disable iff (!rst_n) model_count != 0 |-> ##[0:3] out_valid)
    else $error("dof_fifo: entry not shown within three cycles");
  end else begin : g_flop_head
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count != 0))
    else $error("dof_fifo: out_valid %0d with %0d entries", out_valid, model_count);
  end

  // Check output order and stability
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_front)
  else $error("dof_fifo: out_data %0h, expected %0h", out_data, model_front);

  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid)
  else $error("dof_fifo: out_valid dropped before out_ready");

  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(out_data))
  else $error("dof_fifo: out_data changed while stalled");

endmodule
