// Simulation model of fakeram7_64x256

module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  5:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] memory[0:63];

  // Access the array
  // A write also returns the old word, and rd_out holds while ce_in is low.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
      rd_out <= memory[addr_in];
    end
  end

endmodule
