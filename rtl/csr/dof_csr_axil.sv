// Register port AXI4-Lite front

module dof_csr_axil
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Register file side
    output logic                   write_valid,
    output logic [AXIL_ADDR_W-1:2] write_addr,
    output logic [AXIL_DATA_W-1:0] write_data,
    output logic [            3:0] write_strb,
    input  logic                   write_error,
    output logic [AXIL_ADDR_W-1:2] read_addr,
    input  logic [AXIL_DATA_W-1:0] read_data,
    input  logic                   read_error
);

  logic                   aw_held;
  logic                   w_held;
  logic                   ar_held;
  logic                   b_valid;
  logic                   r_valid;
  logic [AXIL_ADDR_W-1:2] aw_addr;
  logic [AXIL_ADDR_W-1:2] ar_addr;
  logic                   read_valid;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [            3:0] w_strb;
  logic                   b_done;
  logic                   r_done;

  // Ignore byte offsets within a register
  logic                   unused_offset;
  assign unused_offset  = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // Drive handshakes
  // The top level holds these ports low while reset is asserted, so the readies here only
  // follow the held flags and the first cycle after reset can accept an address.
  assign s_axil_awready = !aw_held;
  assign s_axil_wready  = !w_held;
  assign s_axil_arready = !ar_held;
  assign s_axil_bvalid  = b_valid;
  assign s_axil_rvalid  = r_valid;

  assign b_done         = b_valid && s_axil_bready;
  assign r_done         = r_valid && s_axil_rready;

  // Apply a write once address and data are held
  assign write_valid    = aw_held && w_held && !b_valid;
  assign write_addr     = aw_addr;
  assign write_data     = w_data;
  assign write_strb     = w_strb;

  // Sample a read once its address is held
  assign read_valid     = ar_held && !r_valid;
  assign read_addr      = ar_addr;

  // Track the write channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else if (b_done) begin
        aw_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else if (b_done) begin
        w_held <= 1'b0;
      end
      if (write_valid) begin
        b_valid <= 1'b1;
      end else if (b_done) begin
        b_valid <= 1'b0;
      end
    end
  end

  // Track the read channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end else if (r_done) begin
        ar_held <= 1'b0;
      end
      if (read_valid) begin
        r_valid <= 1'b1;
      end else if (r_done) begin
        r_valid <= 1'b0;
      end
    end
  end

  // Capture payloads
  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  // Register responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bresp <= AXI_RESP_OKAY;
      s_axil_rresp <= AXI_RESP_OKAY;
    end else begin
      if (write_valid) begin
        s_axil_bresp <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (read_valid) begin
        s_axil_rresp <= read_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  // Register read data
  always_ff @(posedge clk) begin
    if (read_valid) begin
      s_axil_rdata <= read_error ? '0 : read_data;
    end
  end

endmodule
