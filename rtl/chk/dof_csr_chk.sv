// Register port and job control checker

module dof_csr_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   irq,

    // Job control
    input logic                              start,
    input logic                              abort,
    input logic                              running,
    input logic                              complete_now,
    input logic [ $clog2(QUEUE_DEPTH+1)-1:0] queue_level,
    input logic [$clog2(ERRLOG_DEPTH+1)-1:0] log_count,

    // Event inputs
    input logic tile_valid,
    input logic tile_ready,
    input logic wdma_valid,
    input logic wdma_ready,
    input logic check_valid,
    input logic check_ready,
    input err_code_e check_code
);

  int writes_open;
  int reads_open;

  // Count open register transactions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Check reset outputs
  // The top level holds the ports low during reset. One reset edge must clear every response
  // and the interrupt, and leave the address and data channels ready for the first cycle after.
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("dof_csr: response or irq left high by reset");

  assert property (@(posedge clk) !rst_n |=> s_axil_awready && s_axil_wready && s_axil_arready)
  else $error("dof_csr: register port not ready after a reset edge");

  assert property (@(posedge clk) !rst_n |-> !tile_ready && !wdma_ready && !check_ready)
  else $error("dof_csr: event ready high in reset");

  // Check the manager side of the register port
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("dof_csr: AW dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("dof_csr: W dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("dof_csr: AR dropped or changed before ready");

  // Check the subordinate side of the register port
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("dof_csr: B dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("dof_csr: R dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) writes_open >= 0 && writes_open <= 1)
  else $error("dof_csr: %0d writes open", writes_open);

  assert property (@(posedge clk) disable iff (!rst_n) reads_open >= 0 && reads_open <= 1)
  else $error("dof_csr: %0d reads open", reads_open);

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open == 1)
  else $error("dof_csr: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open == 1)
  else $error("dof_csr: read response without a read");

  // Check queue and log bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_level) <= QUEUE_DEPTH)
  else $error("dof_csr: queue level %0d", queue_level);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(log_count) <= ERRLOG_DEPTH)
  else $error("dof_csr: log count %0d", log_count);

  // Check the job bus
  // An abort applied in the legality cycle of a legal job reaches the units together with its
  // start, so abort may be high with start, but only when it rose in that cycle.
  assert property (@(posedge clk) disable iff (!rst_n) start |-> running)
  else $error("dof_csr: start without a running job");

  assert property (@(posedge clk) disable iff (!rst_n) start && abort |-> $rose(abort))
  else $error("dof_csr: start of a job aborted before its legality cycle");

  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else $error("dof_csr: start longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) abort |-> running)
  else $error("dof_csr: abort without a running job");

  assert property (@(posedge clk) disable iff (!rst_n) abort && !complete_now |=> abort)
  else $error("dof_csr: abort dropped before completion");

  assert property (@(posedge clk) disable iff (!rst_n) complete_now |=> !running)
  else $error("dof_csr: job still running after completion");

  // Check producers of error events
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid && !tile_ready |=> tile_valid)
  else $error("dof_csr: tile event dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) wdma_valid && !wdma_ready |=> wdma_valid)
  else $error("dof_csr: wdma event dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) check_valid && !check_ready |=> check_valid)
  else $error("dof_csr: check event dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> check_code == ERR_CHECK_READ)
  else $error("dof_csr: check event with code %0d", check_code);

endmodule
