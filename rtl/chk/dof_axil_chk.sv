// AXI4-Lite subordinate port checker

module dof_axil_chk
  import dof_pkg::*;
#(
    // Set to 1 in formal runs, where the manager rules constrain the inputs
    parameter bit ENV_ASSUME = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [            2:0] s_axil_awprot,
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
    input logic [            2:0] s_axil_arprot,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   irq
);

  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [2:0]             prot;
  } addr_payload_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] data;
    logic [3:0]             strb;
  } w_payload_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0]             resp;
  } r_payload_t;

  addr_payload_t aw_payload;
  addr_payload_t ar_payload;
  w_payload_t w_payload;
  r_payload_t r_payload;

  assign aw_payload = '{addr: s_axil_awaddr, prot: s_axil_awprot};
  assign ar_payload = '{addr: s_axil_araddr, prot: s_axil_arprot};
  assign w_payload  = '{data: s_axil_wdata, strb: s_axil_wstrb};
  assign r_payload  = '{data: s_axil_rdata, resp: s_axil_rresp};

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Accepted parts of the write and the read in flight
  logic aw_taken;
  logic w_taken;
  logic ar_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
      ar_taken <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_taken <= 1'b1;
      end else if (b_fire) begin
        aw_taken <= 1'b0;
      end
      if (w_fire) begin
        w_taken <= 1'b1;
      end else if (b_fire) begin
        w_taken <= 1'b0;
      end
      if (ar_fire) begin
        ar_taken <= 1'b1;
      end else if (r_fire) begin
        ar_taken <= 1'b0;
      end
    end
  end

  // Previous-cycle state of each waiting channel
  logic b_wait_q;
  logic r_wait_q;
  logic [1:0] bresp_q;
  r_payload_t r_payload_q;

  // Used by the formal assumptions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic aw_wait_q;
  logic w_wait_q;
  logic ar_wait_q;
  addr_payload_t aw_payload_q;
  addr_payload_t ar_payload_q;
  w_payload_t w_payload_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    aw_wait_q <= rst_n && s_axil_awvalid && !s_axil_awready;
    w_wait_q <= rst_n && s_axil_wvalid && !s_axil_wready;
    ar_wait_q <= rst_n && s_axil_arvalid && !s_axil_arready;
    b_wait_q <= rst_n && s_axil_bvalid && !s_axil_bready;
    r_wait_q <= rst_n && s_axil_rvalid && !s_axil_rready;
    aw_payload_q <= aw_payload;
    ar_payload_q <= ar_payload;
    w_payload_q <= w_payload;
    bresp_q <= s_axil_bresp;
    r_payload_q <= r_payload;
  end

  function automatic logic resp_ok(input logic [1:0] resp);
    return resp == AXI_RESP_OKAY || resp == AXI_RESP_SLVERR;
  endfunction

  // Subordinate rules, single-expression form
  f_reset_quiet :
  assert property (@(posedge clk) rst_n || !(s_axil_awready || s_axil_wready || s_axil_bvalid
                                             || s_axil_arready || s_axil_rvalid || irq));

  f_b_hold :
  assert property (@(posedge clk) !(rst_n && b_wait_q) || s_axil_bvalid);
  f_b_stable :
  assert property (@(posedge clk) !(rst_n && b_wait_q) || s_axil_bresp == bresp_q);
  f_b_complete :
  assert property (@(posedge clk) !(rst_n && s_axil_bvalid) || (aw_taken && w_taken));
  f_b_resp :
  assert property (@(posedge clk) !(rst_n && s_axil_bvalid) || resp_ok(s_axil_bresp));
  f_aw_one :
  assert property (@(posedge clk) !(rst_n && aw_fire) || !aw_taken);
  f_w_one :
  assert property (@(posedge clk) !(rst_n && w_fire) || !w_taken);

  f_r_hold :
  assert property (@(posedge clk) !(rst_n && r_wait_q) || s_axil_rvalid);
  f_r_stable :
  assert property (@(posedge clk) !(rst_n && r_wait_q) || r_payload == r_payload_q);
  f_r_issued :
  assert property (@(posedge clk) !(rst_n && s_axil_rvalid) || ar_taken);
  f_r_resp :
  assert property (@(posedge clk) !(rst_n && s_axil_rvalid) || resp_ok(s_axil_rresp));
  f_ar_one :
  assert property (@(posedge clk) !(rst_n && ar_fire) || !ar_taken);

  // Manager rules
  if (ENV_ASSUME) begin : g_env
    e_reset_quiet :
    assume property (@(posedge clk) rst_n || !(s_axil_awvalid || s_axil_wvalid || s_axil_arvalid));
    e_aw_hold :
    assume property (@(posedge clk) !(rst_n && aw_wait_q) ||
                     (s_axil_awvalid && aw_payload == aw_payload_q));
    e_w_hold :
    assume property (@(posedge clk) !(rst_n && w_wait_q) ||
                     (s_axil_wvalid && w_payload == w_payload_q));
    e_ar_hold :
    assume property (@(posedge clk) !(rst_n && ar_wait_q) ||
                     (s_axil_arvalid && ar_payload == ar_payload_q));
  end else begin : g_env
`ifndef FORMAL
    a_mgr_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid)
    else $error("axil: manager valid high in reset");
    a_mgr_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
        aw_payload
    ))
    else $error("axil: awvalid dropped or AW payload changed before awready");
    a_mgr_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
        w_payload
    ))
    else $error("axil: wvalid dropped or W payload changed before wready");
    a_mgr_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
        ar_payload
    ))
    else $error("axil: arvalid dropped or AR payload changed before arready");
`endif
  end

`ifndef FORMAL
  // Subordinate rules, concurrent form
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid
                   && !s_axil_arready && !s_axil_rvalid && !irq)
  else
    $error(
        "axil: output high in reset (awready %0d wready %0d bvalid %0d arready %0d rvalid %0d irq %0d)",
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        irq
    );

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("axil: bvalid dropped or bresp changed before bready");
  a_b_complete :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_taken && w_taken)
  else $error("axil: write response before both address and data were accepted");
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> resp_ok(s_axil_bresp))
  else $error("axil: bresp %0d is neither OKAY nor SLVERR", s_axil_bresp);
  a_aw_one :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_taken)
  else $error("axil: write address accepted before the previous response was taken");
  a_w_one :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> !w_taken)
  else $error("axil: write data accepted before the previous response was taken");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      r_payload
  ))
  else $error("axil: rvalid dropped or R payload changed before rready");
  a_r_issued :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_taken)
  else $error("axil: read data with no read address accepted");
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> resp_ok(s_axil_rresp))
  else $error("axil: rresp %0d is neither OKAY nor SLVERR", s_axil_rresp);
  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_taken)
  else $error("axil: read address accepted before the previous read data was taken");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ))
  else $error("axil: unknown ready, valid or irq");
`endif

endmodule
