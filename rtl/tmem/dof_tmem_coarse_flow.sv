// Coarse flow array

module dof_tmem_coarse_flow
  import dof_pkg::*;
#(
    parameter  int unsigned DEPTH  = L1_PIXELS / CFLOW_WORD_PX,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned WORD_W = CFLOW_WORD_PX * $bits(flow_t)
) (
    input logic clk,
    input logic rst_n,

    input logic              sink_valid,
    input logic [ADDR_W-1:0] sink_addr,
    input logic [WORD_W-1:0] sink_data,

    input  logic              read_valid,
    output logic              read_ready,
    input  logic [ADDR_W-1:0] read_addr,
    output logic              read_done,
    output logic [WORD_W-1:0] read_data,

    input  logic              prior_valid,
    output logic              prior_ready,
    input  logic [ADDR_W-1:0] prior_addr,
    input  logic [WORD_W-1:0] prior_data,

    output logic busy
);

  logic grant_read;
  logic grant_prior;

  logic access_valid_q;
  logic access_we_q;
  logic access_read_q;
  logic [ADDR_W-1:0] access_addr_q;
  logic [WORD_W-1:0] access_wdata_q;

  // Arbitrate the port
  // Stage 7 always wins, and it writes at most every other cycle, so a read waits at most one
  // cycle. The prior only ever meets the other clients when ownership is broken.
  assign read_ready  = !sink_valid;
  assign prior_ready = !sink_valid && !read_valid;
  assign grant_read  = read_valid && read_ready;
  assign grant_prior = prior_valid && prior_ready;

  // Register the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
      access_we_q <= 1'b0;
      access_read_q <= 1'b0;
    end else begin
      access_valid_q <= sink_valid || grant_read || grant_prior;
      access_we_q <= sink_valid || grant_prior;
      access_read_q <= grant_read;
    end
  end

  always_ff @(posedge clk) begin
    if (sink_valid) begin
      access_addr_q  <= sink_addr;
      access_wdata_q <= sink_data;
    end else if (grant_read) begin
      access_addr_q <= read_addr;
    end else if (grant_prior) begin
      access_addr_q  <= prior_addr;
      access_wdata_q <= prior_data;
    end
  end

  dof_sp_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (access_valid_q),
      .we   (access_we_q),
      .addr (access_addr_q),
      .wdata(access_wdata_q),
      .rdata(read_data)
  );

  // Mark the read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= access_read_q;
    end
  end

  assign busy = access_valid_q || read_done;

endmodule
