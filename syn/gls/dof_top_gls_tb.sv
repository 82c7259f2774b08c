// Gate-level reset test of dof_top

`timescale 1ns / 10ps

module dof_top_gls_tb;
  import dof_pkg::*;

  localparam int unsigned CHECK_CYCLES = 500;
  localparam int unsigned RESPONSE_LIMIT = 16;
  localparam int unsigned CONTROLS = 13;
  localparam logic [AXIL_DATA_W-1:0] ID_EXPECTED = 32'h444F_4602;
  localparam logic [AXIL_DATA_W-1:0] IRQ_ENABLE_ALL = 32'h0000_007F;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CONTROLS-1:0] failed;
  int unsigned reset_cycles = 1;
  int unsigned passed = 0;
  int unsigned access_failed = 0;
  bit access = 1'b0;

  always #1.25 clk = ~clk;

  // AXI4 manager, answered by an idle memory
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic m_axi_awvalid;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;

  // AXI4-Lite subordinate, driven by the access sequence
  logic s_axil_awvalid = 1'b0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_arvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = 'x;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = 'x;
  logic [3:0] s_axil_wstrb = 'x;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = 'x;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // Drive handshakes to fixed values and every payload to X
  dof_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     ({AXI_ID_W{1'bx}}),
      .m_axi_rdata   ({AXI_DATA_W{1'bx}}),
      .m_axi_rresp   (2'bxx),
      .m_axi_rlast   (1'bx),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ({AXI_ID_W{1'bx}}),
      .m_axi_bresp   (2'bxx),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // Watch the control outputs
  dof_gls_watch #(
      .NAME("m_axi_arvalid")
  ) u_arvalid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_arvalid),
      .failed(failed[0])
  );
  dof_gls_watch #(
      .NAME("m_axi_rready")
  ) u_rready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_rready),
      .failed(failed[1])
  );
  dof_gls_watch #(
      .NAME("m_axi_awvalid")
  ) u_awvalid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_awvalid),
      .failed(failed[2])
  );
  dof_gls_watch #(
      .NAME("m_axi_wvalid")
  ) u_wvalid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_wvalid),
      .failed(failed[3])
  );
  dof_gls_watch #(
      .NAME("m_axi_bready")
  ) u_bready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (m_axi_bready),
      .failed(failed[4])
  );
  dof_gls_watch #(
      .NAME("s_axil_awready")
  ) u_axil_awready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_awready),
      .failed(failed[5])
  );
  dof_gls_watch #(
      .NAME("s_axil_wready")
  ) u_axil_wready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_wready),
      .failed(failed[6])
  );
  dof_gls_watch #(
      .NAME("s_axil_bvalid")
  ) u_axil_bvalid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_bvalid),
      .failed(failed[7])
  );
  dof_gls_watch #(
      .NAME("s_axil_bresp"),
      .WIDTH(2),
      .RESET_LOW(1'b0)
  ) u_axil_bresp (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_bresp),
      .failed(failed[8])
  );
  dof_gls_watch #(
      .NAME("s_axil_arready")
  ) u_axil_arready (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_arready),
      .failed(failed[9])
  );
  dof_gls_watch #(
      .NAME("s_axil_rvalid")
  ) u_axil_rvalid (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_rvalid),
      .failed(failed[10])
  );
  dof_gls_watch #(
      .NAME("s_axil_rresp"),
      .WIDTH(2),
      .RESET_LOW(1'b0)
  ) u_axil_rresp (
      .clk   (clk),
      .rst_n (rst_n),
      .value (s_axil_rresp),
      .failed(failed[11])
  );
  dof_gls_watch #(
      .NAME("irq")
  ) u_irq (
      .clk   (clk),
      .rst_n (rst_n),
      .value (irq),
      .failed(failed[12])
  );

  // Count one access check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("gls: PASS %s", what);
    end else begin
      access_failed++;
      $display("gls: FAIL %s", what);
    end
  endfunction

  // Step to just before the next rising edge, where every input and output is settled
  task automatic before_edge();
    @(negedge clk);
    #1.0;
  endtask

  // Step to just after the next rising edge, where inputs change
  task automatic after_edge();
    @(posedge clk);
    #0.5;
  endtask

  // Run one write, one read or both together
  // Requests are presented now and held until taken, and both responses are collected, within
  // RESPONSE_LIMIT cycles. first_taken tells whether every request was taken on the first edge.
  task automatic transfer(input bit do_write, input logic [AXIL_ADDR_W-1:0] write_addr,
                          input logic [AXIL_DATA_W-1:0] write_data, input bit do_read,
                          input logic [AXIL_ADDR_W-1:0] read_addr, output bit first_taken,
                          output bit write_seen, output logic [1:0] write_resp,
                          output bit read_seen, output logic [AXIL_DATA_W-1:0] read_data,
                          output logic [1:0] read_resp);
    bit aw_pending = do_write;
    bit w_pending = do_write;
    bit ar_pending = do_read;
    int unsigned cycles = 0;

    write_seen = 1'b0;
    read_seen = 1'b0;
    write_resp = 'x;
    read_data = 'x;
    read_resp = 'x;
    s_axil_awvalid = do_write;
    s_axil_awaddr = do_write ? write_addr : 'x;
    s_axil_wvalid = do_write;
    s_axil_wdata = do_write ? write_data : 'x;
    s_axil_wstrb = do_write ? 4'hF : 'x;
    s_axil_arvalid = do_read;
    s_axil_araddr = do_read ? read_addr : 'x;

    while (cycles < RESPONSE_LIMIT &&
           (aw_pending || w_pending || ar_pending || write_seen != do_write || read_seen != do_read)) begin
      before_edge();
      aw_pending = aw_pending && s_axil_awready !== 1'b1;
      w_pending  = w_pending && s_axil_wready !== 1'b1;
      ar_pending = ar_pending && s_axil_arready !== 1'b1;
      if (cycles == 0) begin
        first_taken = !(aw_pending || w_pending || ar_pending);
      end
      if (s_axil_bvalid === 1'b1) begin
        write_seen = 1'b1;
        write_resp = s_axil_bresp;
      end
      if (s_axil_rvalid === 1'b1) begin
        read_seen = 1'b1;
        read_data = s_axil_rdata;
        read_resp = s_axil_rresp;
      end

      // Withdraw what the edge takes
      after_edge();
      if (!aw_pending) begin
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 'x;
      end
      if (!w_pending) begin
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = 'x;
        s_axil_wstrb  = 'x;
      end
      if (!ar_pending) begin
        s_axil_arvalid = 1'b0;
        s_axil_araddr  = 'x;
      end
      cycles++;
    end
  endtask

  // Write IRQ_ENABLE and read it in the first cycle after reset
  // A read and a write accepted in the same cycle are independent, so the read returns the reset
  // value. The register then reads back the value written, and ID its fixed value.
  task automatic first_cycle_access();
    bit first_taken;
    bit write_seen;
    bit read_seen;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    logic [AXIL_DATA_W-1:0] read_data;

    transfer(1'b1, REG_IRQ_ENABLE, IRQ_ENABLE_ALL, 1'b1, REG_IRQ_ENABLE, first_taken, write_seen,
             write_resp, read_seen, read_data, read_resp);
    check(first_taken, "write and read taken on the first edge after reset");
    check(write_seen && write_resp === AXI_RESP_OKAY, $sformatf(
          "IRQ_ENABLE write: response %0s, resp %b, expected OKAY",
          write_seen ? "seen" : "missing",
          write_resp
          ));
    check(read_seen && read_resp === AXI_RESP_OKAY && read_data === '0, $sformatf(
          "IRQ_ENABLE read with the write: %0s, data %h resp %b, expected 00000000 OKAY",
          read_seen ? "seen" : "missing",
          read_data,
          read_resp
          ));

    // Read back the written register and the identifier
    transfer(1'b0, 'x, 'x, 1'b1, REG_IRQ_ENABLE, first_taken, write_seen, write_resp, read_seen,
             read_data, read_resp);
    check(read_seen && read_resp === AXI_RESP_OKAY && read_data === IRQ_ENABLE_ALL, $sformatf(
          "IRQ_ENABLE read back: %0s, data %h resp %b, expected %h OKAY",
          read_seen ? "seen" : "missing",
          read_data,
          read_resp,
          IRQ_ENABLE_ALL
          ));
    transfer(1'b0, 'x, 'x, 1'b1, REG_ID, first_taken, write_seen, write_resp, read_seen, read_data,
             read_resp);
    check(read_seen && read_resp === AXI_RESP_OKAY && read_data === ID_EXPECTED, $sformatf(
          "ID read: %0s, data %h resp %b, expected %h OKAY",
          read_seen ? "seen" : "missing",
          read_data,
          read_resp,
          ID_EXPECTED
          ));
  endtask

  // Reset from X, run idle or with the access, and count the results
  // Inputs change 0.5 ns after a rising edge, between the watches' samples.
  initial begin
    int unsigned failures;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    access = $test$plusargs("access");
    $display("gls: dof_top from X, reset for %0d cycles, %0s", reset_cycles,
             access ? "register access in the first cycle after reset" : "inputs idle");
    repeat (reset_cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    if (access) begin
      first_cycle_access();
    end
    repeat (CHECK_CYCLES) @(posedge clk);
    @(posedge clk);
    failures = access_failed;
    for (int index = 0; index < CONTROLS; index++) begin
      failures += failed[index];
    end
    passed += CONTROLS - $countones(failed);
    $display("gls: %0d cycles checked after reset", CHECK_CYCLES);
    $display("%0d passed, %0d failed", passed, failures);
    $finish;
  end

endmodule
