// Watch of one gate-level output

`timescale 1ns / 10ps

module dof_gls_watch #(
    parameter string NAME = "control",
    parameter int unsigned WIDTH = 1,
    parameter bit RESET_LOW = 1'b1,
    parameter real SAMPLE_DELAY = 0.25
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] value,
    output logic             failed
);

  logic reset_applied = 1'b0;

  initial failed = 1'b0;

  // Note the first rising edge in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_applied <= 1'b1;
    end
  end

  // Sample shortly after every clock edge
  // The testbench changes inputs between the samples, so a combinational path from an input is
  // seen as well as every register update. A valid, ready or irq must be low from the first reset
  // edge on, and every watched output must be known once rst_n is high.
  always @(clk) begin
    #(SAMPLE_DELAY);
    if (reset_applied && !failed) begin
      if (rst_n !== 1'b1) begin
        if (RESET_LOW && value !== '0) begin
          $display("gls: %s is %b in reset at %0.2f ns, expected 0", NAME, value, $realtime);
          failed <= 1'b1;
        end
      end else if ($isunknown(value)) begin
        $display("gls: %s is %b after reset at %0.2f ns", NAME, value, $realtime);
        failed <= 1'b1;
      end
    end
  end

endmodule
