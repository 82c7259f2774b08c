// Watch of one gate-level control output

`timescale 1ns / 10ps

module dof_gls_watch #(
    parameter string NAME = "control",
    parameter bit RESET_LOW = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic value,
    output logic failed
);

  logic in_reset = 1'b0;
  logic reset_value = 1'b0;

  initial failed = 1'b0;

  // Check the output on every falling edge
  // It must be known on every cycle after reset. A valid or ready output must also be low on the
  // last cycle of reset.
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      in_reset <= 1'b1;
      reset_value <= value;
    end else begin
      in_reset <= 1'b0;
      if (RESET_LOW && in_reset && reset_value !== 1'b0 && !failed) begin
        $display("gls: %s is %b at the end of reset, expected 0", NAME, reset_value);
        failed <= 1'b1;
      end else if ($isunknown(value) && !failed) begin
        $display("gls: %s is %b at %0t after reset", NAME, value, $time);
        failed <= 1'b1;
      end
    end
  end

endmodule
