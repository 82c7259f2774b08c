// Read DMA tag queue and read data intake

module dof_rdma_tag
  import dof_pkg::*;
  import dof_rdma_pkg::*;
#(
    parameter int unsigned DEPTH = BUFFER_DEPTH,
    localparam int unsigned BUFFER_ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Burst tags
    input  logic                   burst_load,
    input  logic [BURST_LEN_W-1:0] burst_len_m1,
    output logic                   tag_space,

    // Row descriptors
    input  logic      row_push,
    input  row_desc_t row_push_desc,
    output logic      row_space,
    output logic      row_valid,
    output row_desc_t row_desc,
    input  logic      row_pop,

    // Read data
    input  logic                  r_valid,
    output logic                  r_ready,
    input  logic [AXI_DATA_W-1:0] r_data,
    input  logic [           1:0] r_resp,

    // Data buffer write port
    output logic                     buffer_we,
    output logic [BUFFER_ADDR_W-1:0] buffer_waddr,
    output logic [     AXI_DATA_W:0] buffer_wdata,

    output logic idle
);

  localparam int unsigned ROW_COUNT_W = $clog2(ROW_QUEUE_DEPTH + 1);

  logic                     tag_valid;
  logic [   INFLIGHT_W-1:0] inflight;
  logic                     retire;
  logic [  BURST_LEN_W-1:0] tag_len_m1;
  logic [  BURST_LEN_W-1:0] beat_index;
  logic                     rx_valid;
  logic                     r_failed;
  logic                     rx_err;
  logic [   AXI_DATA_W-1:0] rx_data;
  logic [BUFFER_ADDR_W-1:0] write_pointer;
  logic [  ROW_COUNT_W-1:0] unused_row_count;

  // Queue burst lengths
  dof_fifo #(
      .WIDTH(BURST_LEN_W),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_load),
      .in_ready (tag_space),
      .in_data  (burst_len_m1),
      .out_valid(tag_valid),
      .out_ready(retire),
      .out_data (tag_len_m1),
      .count    (inflight)
  );

  // Queue row descriptors
  dof_fifo #(
      .WIDTH($bits(row_desc_t)),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_row_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_push),
      .in_ready (row_space),
      .in_data  (row_push_desc),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row_desc),
      .count    (unused_row_count)
  );

  // Register read data
  // Space for every beat was reserved before its address went out, so ready stays high.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_ready  <= 1'b0;
      rx_valid <= 1'b0;
    end else begin
      r_ready  <= 1'b1;
      rx_valid <= r_valid && r_ready;
    end
  end

  // Zero the data of failed beats
  assign r_failed = r_resp == AXI_RESP_SLVERR || r_resp == AXI_RESP_DECERR;

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) begin
      rx_err  <= r_failed;
      rx_data <= r_failed ? '0 : r_data;
    end
  end

  // Count beats of the head burst
  assign retire = rx_valid && tag_valid && beat_index == tag_len_m1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index    <= '0;
      write_pointer <= '0;
    end else if (rx_valid) begin
      beat_index    <= retire ? '0 : beat_index + 1'b1;
      write_pointer <= write_pointer + 1'b1;
    end
  end

  // Write the buffer
  assign buffer_we = rx_valid;
  assign buffer_waddr = write_pointer;
  assign buffer_wdata = {rx_err, rx_data};

  assign idle = !rx_valid && inflight == '0 && !row_valid;

endmodule
