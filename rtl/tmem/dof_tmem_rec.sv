// L0 record array with fixed-slot arbitration

module dof_tmem_rec
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dof_mem_port_if.server rec_loader,
    dof_mem_port_if.server rec_source,
    dof_mem_port_if.server rec_former,
    dof_mem_port_if.server rec_drain,

    output logic busy
);

  localparam int unsigned PORTS = 4;
  localparam int unsigned PORT_W = $clog2(PORTS);

  // Slot order of the clients
  localparam logic [PORT_W-1:0] PORT_LOADER = 2'd0;
  localparam logic [PORT_W-1:0] PORT_SOURCE = 2'd1;
  localparam logic [PORT_W-1:0] PORT_FORMER = 2'd2;
  localparam logic [PORT_W-1:0] PORT_DRAIN = 2'd3;

  logic [PORTS-1:0] slot_q;
  logic [PORTS-1:0] request_valid;
  logic [PORTS-1:0] request_we;
  logic [PORTS-1:0][REC_ADDR_W-1:0] request_addr;
  logic [PORTS-1:0][REC_WORD_W-1:0] request_wdata;

  logic grant;
  logic [PORT_W-1:0] grant_port;

  logic access_valid_q;
  logic access_we_q;
  logic [PORT_W-1:0] access_port_q;
  logic [REC_ADDR_W-1:0] access_addr_q;
  logic [REC_WORD_W-1:0] access_wdata_q;

  logic read_valid_q;
  logic [PORT_W-1:0] read_port_q;
  logic [REC_WORD_W-1:0] ram_rdata;

  logic [PORTS-1:0] response_valid_q;
  logic [REC_WORD_W-1:0] response_data_q;

  // Gather the requests
  assign request_valid = {
    rec_drain.req_valid, rec_former.req_valid, rec_source.req_valid, rec_loader.req_valid
  };
  assign request_we = {rec_drain.req_we, rec_former.req_we, rec_source.req_we, rec_loader.req_we};
  assign request_addr = {
    rec_drain.req_addr, rec_former.req_addr, rec_source.req_addr, rec_loader.req_addr
  };
  assign request_wdata = {
    rec_drain.req_wdata, rec_former.req_wdata, rec_source.req_wdata, rec_loader.req_wdata
  };

  // Rotate the slot
  // Each client owns one cycle in four whether or not it uses it, so the read latency and the
  // service rate never depend on the other clients.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (slot_q == '0) begin
      slot_q <= PORTS'(1);
    end else begin
      slot_q <= {slot_q[PORTS-2:0], slot_q[PORTS-1]};
    end
  end

  assign rec_loader.req_ready = slot_q[PORT_LOADER];
  assign rec_source.req_ready = slot_q[PORT_SOURCE];
  assign rec_former.req_ready = slot_q[PORT_FORMER];
  assign rec_drain.req_ready  = slot_q[PORT_DRAIN];

  // Select the slot owner
  always_comb begin
    grant = 1'b0;
    grant_port = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (slot_q[port] && request_valid[port]) begin
        grant = 1'b1;
        grant_port = PORT_W'(port);
      end
    end
  end

  // Register the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
      access_we_q <= 1'b0;
      access_port_q <= '0;
    end else begin
      access_valid_q <= grant;
      access_we_q <= grant && request_we[grant_port];
      access_port_q <= grant_port;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      access_addr_q  <= request_addr[grant_port];
      access_wdata_q <= request_wdata[grant_port];
    end
  end

  dof_sp_ram #(
      .DEPTH(REC_WORDS),
      .WIDTH(REC_WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (access_valid_q),
      .we   (access_we_q),
      .addr (access_addr_q),
      .wdata(access_wdata_q),
      .rdata(ram_rdata)
  );

  // Track the read through the array
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_port_q  <= '0;
    end else begin
      read_valid_q <= access_valid_q && !access_we_q;
      read_port_q  <= access_port_q;
    end
  end

  // Register the response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid_q <= '0;
    end else begin
      response_valid_q <= '0;
      if (read_valid_q) begin
        response_valid_q[read_port_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      response_data_q <= ram_rdata;
    end
  end

  assign rec_loader.rsp_valid = response_valid_q[PORT_LOADER];
  assign rec_source.rsp_valid = response_valid_q[PORT_SOURCE];
  assign rec_former.rsp_valid = response_valid_q[PORT_FORMER];
  assign rec_drain.rsp_valid = response_valid_q[PORT_DRAIN];
  assign rec_loader.rsp_rdata = response_data_q;
  assign rec_source.rsp_rdata = response_data_q;
  assign rec_former.rsp_rdata = response_data_q;
  assign rec_drain.rsp_rdata = response_data_q;

  assign busy = access_valid_q || read_valid_q || (response_valid_q != '0);

endmodule
