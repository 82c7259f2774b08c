// Simulation model of fakeregfile_64x64

module fakeregfile_64x64 (
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] memory[0:63];

  // Write port
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // Read port
  // A read of the word written on the same edge returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
