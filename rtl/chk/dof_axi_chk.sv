// AXI4 manager port checker

module dof_axi_chk
  import dof_pkg::*;
#(
    // Set to 1 in formal runs, where the subordinate rules constrain the inputs
    parameter bit ENV_ASSUME = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp
);

  // The length queues hold twice the legal outstanding count, so a manager that
  // overruns the limit is reported by the limit rule and not by a corrupted queue.
  localparam int unsigned LENGTH_DEPTH = 2 * AXI_MAX_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(LENGTH_DEPTH);
  localparam int unsigned COUNTER_W = PTR_W + 1;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } addr_payload_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_payload_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_payload_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_payload_t;

  addr_payload_t ar_payload;
  addr_payload_t aw_payload;
  w_payload_t w_payload;
  r_payload_t r_payload;
  b_payload_t b_payload;

  assign ar_payload = '{
          id: m_axi_arid,
          addr: m_axi_araddr,
          len: m_axi_arlen,
          size: m_axi_arsize,
          burst: m_axi_arburst,
          cache: m_axi_arcache,
          prot: m_axi_arprot
      };
  assign aw_payload = '{
          id: m_axi_awid,
          addr: m_axi_awaddr,
          len: m_axi_awlen,
          size: m_axi_awsize,
          burst: m_axi_awburst,
          cache: m_axi_awcache,
          prot: m_axi_awprot
      };
  assign w_payload = '{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast};
  assign r_payload = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};
  assign b_payload = '{id: m_axi_bid, resp: m_axi_bresp};

  // Handshakes
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Burst shape rules
  function automatic logic shape_ok(input addr_payload_t request);
    return request.id == '0 && request.addr[3:0] == '0 && request.len < AXI_LEN_W'(AXI_MAX_BEATS)
        && request.size == AXI_SIZE_16B && request.burst == AXI_BURST_INCR
        && request.cache == AXI_CACHE_DEFAULT && request.prot == 3'b000;
  endfunction

  function automatic logic within_4k(input logic [11:4] beat, input logic [AXI_LEN_W-1:0] len);
    return ({2'b00, beat} + {2'b00, len}) < 10'd256;
  endfunction

  // Previous-cycle state of each waiting channel
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  addr_payload_t ar_payload_q;
  addr_payload_t aw_payload_q;
  w_payload_t w_payload_q;

  // Used by the formal assumptions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic r_wait_q;
  logic b_wait_q;
  r_payload_t r_payload_q;
  b_payload_t b_payload_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    ar_wait_q <= rst_n && m_axi_arvalid && !m_axi_arready;
    aw_wait_q <= rst_n && m_axi_awvalid && !m_axi_awready;
    w_wait_q <= rst_n && m_axi_wvalid && !m_axi_wready;
    r_wait_q <= rst_n && m_axi_rvalid && !m_axi_rready;
    b_wait_q <= rst_n && m_axi_bvalid && !m_axi_bready;
    ar_payload_q <= ar_payload;
    aw_payload_q <= aw_payload;
    w_payload_q <= w_payload;
    r_payload_q <= r_payload;
    b_payload_q <= b_payload;
  end

  // Read burst tracking
  logic [AXI_LEN_W-1:0] rd_len_queue[LENGTH_DEPTH];
  logic [PTR_W-1:0] rd_head;
  logic [PTR_W-1:0] rd_tail;
  logic [COUNTER_W-1:0] rd_outstanding;
  logic [AXI_LEN_W-1:0] r_beat;
  logic r_last_expected;
  logic r_done;

  assign r_last_expected = r_beat == rd_len_queue[rd_head];
  assign r_done = r_fire && r_last_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_head <= '0;
      rd_tail <= '0;
      rd_outstanding <= '0;
      r_beat <= '0;
    end else begin
      if (ar_fire) begin
        rd_len_queue[rd_tail] <= m_axi_arlen;
        rd_tail <= rd_tail + 1'b1;
      end
      if (r_fire) begin
        r_beat <= r_last_expected ? '0 : r_beat + 1'b1;
      end
      if (r_done) begin
        rd_head <= rd_head + 1'b1;
      end
      rd_outstanding <= rd_outstanding + COUNTER_W'(ar_fire) - COUNTER_W'(r_done);
    end
  end

  // Write burst tracking
  logic [AXI_LEN_W-1:0] aw_len_queue[LENGTH_DEPTH];
  logic [PTR_W-1:0] aw_head;
  logic [PTR_W-1:0] aw_tail;
  logic [COUNTER_W-1:0] aw_waiting_data;
  logic [COUNTER_W-1:0] wr_data_done;
  logic [COUNTER_W-1:0] wr_outstanding;
  logic [AXI_LEN_W-1:0] w_beat;
  logic w_has_address;
  logic [AXI_LEN_W-1:0] w_len;
  logic w_last_expected;
  logic w_done;

  assign w_has_address = aw_waiting_data != '0 || aw_fire;
  assign w_len = (aw_waiting_data != '0) ? aw_len_queue[aw_head] : m_axi_awlen;
  assign w_last_expected = w_beat == w_len;
  assign w_done = w_fire && w_last_expected;

  // A burst whose data completes in its address cycle never enters the queue
  logic aw_bypass;
  assign aw_bypass = aw_fire && aw_waiting_data == '0 && w_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= '0;
      aw_tail <= '0;
      aw_waiting_data <= '0;
      wr_data_done <= '0;
      wr_outstanding <= '0;
      w_beat <= '0;
    end else begin
      if (aw_fire && !aw_bypass) begin
        aw_len_queue[aw_tail] <= m_axi_awlen;
        aw_tail <= aw_tail + 1'b1;
      end
      if (w_fire) begin
        w_beat <= w_last_expected ? '0 : w_beat + 1'b1;
      end
      if (w_done && aw_waiting_data != '0) begin
        aw_head <= aw_head + 1'b1;
      end
      aw_waiting_data <= aw_waiting_data + COUNTER_W'(aw_fire) - COUNTER_W'(w_done && w_has_address);
      wr_data_done <= wr_data_done + COUNTER_W'(w_done && w_has_address) - COUNTER_W'(b_fire);
      wr_outstanding <= wr_outstanding + COUNTER_W'(aw_fire) - COUNTER_W'(b_fire);
    end
  end

  // Manager rules, single-expression form
  f_reset_quiet :
  assert property (@(posedge clk) rst_n || !(m_axi_arvalid || m_axi_rready || m_axi_awvalid
                                             || m_axi_wvalid || m_axi_bready));

  f_ar_hold :
  assert property (@(posedge clk) !(rst_n && ar_wait_q) || m_axi_arvalid);
  f_ar_stable :
  assert property (@(posedge clk) !(rst_n && ar_wait_q) || ar_payload == ar_payload_q);
  f_ar_shape :
  assert property (@(posedge clk) !(rst_n && m_axi_arvalid) || shape_ok(ar_payload));
  f_ar_4k :
  assert property (@(posedge clk) !(rst_n && m_axi_arvalid) || within_4k(
      m_axi_araddr[11:4], m_axi_arlen
  ));

  f_aw_hold :
  assert property (@(posedge clk) !(rst_n && aw_wait_q) || m_axi_awvalid);
  f_aw_stable :
  assert property (@(posedge clk) !(rst_n && aw_wait_q) || aw_payload == aw_payload_q);
  f_aw_shape :
  assert property (@(posedge clk) !(rst_n && m_axi_awvalid) || shape_ok(aw_payload));
  f_aw_4k :
  assert property (@(posedge clk) !(rst_n && m_axi_awvalid) || within_4k(
      m_axi_awaddr[11:4], m_axi_awlen
  ));

  f_w_hold :
  assert property (@(posedge clk) !(rst_n && w_wait_q) || m_axi_wvalid);
  f_w_stable :
  assert property (@(posedge clk) !(rst_n && w_wait_q) || w_payload == w_payload_q);
  f_w_after_aw :
  assert property (@(posedge clk) !(rst_n && w_fire) || w_has_address);
  f_w_last :
  assert property (@(posedge clk) !(rst_n && w_fire) || m_axi_wlast == w_last_expected);

  f_rd_limit :
  assert property (@(posedge clk) !rst_n || rd_outstanding <= COUNTER_W'(AXI_MAX_OUTSTANDING));
  f_wr_limit :
  assert property (@(posedge clk) !rst_n || wr_outstanding <= COUNTER_W'(AXI_MAX_OUTSTANDING));
  f_rready :
  assert property (@(posedge clk) !(rst_n && rd_outstanding != '0) || m_axi_rready);
  f_bready :
  assert property (@(posedge clk) !(rst_n && wr_outstanding != '0) || m_axi_bready);

  // Subordinate rules
  if (ENV_ASSUME) begin : g_env
    e_reset_quiet :
    assume property (@(posedge clk) rst_n || !(m_axi_rvalid || m_axi_bvalid));
    e_r_hold :
    assume property (@(posedge clk) !(rst_n && r_wait_q) || m_axi_rvalid);
    e_r_stable :
    assume property (@(posedge clk) !(rst_n && r_wait_q) || r_payload == r_payload_q);
    e_r_issued :
    assume property (@(posedge clk) !(rst_n && m_axi_rvalid) || rd_outstanding != '0);
    e_r_last :
    assume property (@(posedge clk) !(rst_n && m_axi_rvalid) || m_axi_rlast == r_last_expected);
    e_b_hold :
    assume property (@(posedge clk) !(rst_n && b_wait_q) || m_axi_bvalid);
    e_b_stable :
    assume property (@(posedge clk) !(rst_n && b_wait_q) || b_payload == b_payload_q);
    e_b_issued :
    assume property (@(posedge clk) !(rst_n && m_axi_bvalid) || wr_data_done != '0);
  end else begin : g_env
`ifndef FORMAL
    a_sub_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !m_axi_rvalid && !m_axi_bvalid)
    else $error("axi: rvalid or bvalid high in reset");
    a_sub_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
        r_payload
    ))
    else $error("axi: rvalid dropped or R payload changed before rready");
    a_sub_r_issued :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_outstanding != '0)
    else $error("axi: R beat with no read burst outstanding");
    a_sub_r_last :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_rvalid |-> m_axi_rlast == r_last_expected)
    else
      $error(
          "axi: rlast %0d on beat %0d of a %0d-beat burst",
          m_axi_rlast,
          r_beat,
          rd_len_queue[rd_head] + 1
      );
    a_sub_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
        b_payload
    ))
    else $error("axi: bvalid dropped or bresp changed before bready");
    a_sub_b_issued :
    assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_data_done != '0)
    else $error("axi: B response before the burst's last W beat");
`endif
  end

`ifndef FORMAL
  // Manager rules, concurrent form
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid
                   && !m_axi_wvalid && !m_axi_bready)
  else
    $error(
        "axi: output high in reset (arvalid %0d rready %0d awvalid %0d wvalid %0d bready %0d)",
        m_axi_arvalid,
        m_axi_rready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready
    );

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ))
  else $error("axi: arvalid dropped or AR payload changed before arready");
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> shape_ok(ar_payload))
  else
    $error(
        "axi: AR id %0h addr %0h len %0d size %0d burst %0d cache %0h prot %0h breaks the burst rules",
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
    );
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> within_4k(
      m_axi_araddr[11:4], m_axi_arlen
  ))
  else $error("axi: AR addr %0h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ))
  else $error("axi: awvalid dropped or AW payload changed before awready");
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> shape_ok(aw_payload))
  else
    $error(
        "axi: AW id %0h addr %0h len %0d size %0d burst %0d cache %0h prot %0h breaks the burst rules",
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
    );
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> within_4k(
      m_axi_awaddr[11:4], m_axi_awlen
  ))
  else $error("axi: AW addr %0h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ))
  else $error("axi: wvalid dropped or W payload changed before wready");
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_has_address)
  else $error("axi: W beat with no write address issued ahead of it");
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> m_axi_wlast == w_last_expected)
  else $error("axi: wlast %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat, w_len + 1);

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_outstanding == COUNTER_W'(AXI_MAX_OUTSTANDING) |-> !ar_fire || r_done)
  else $error("axi: read burst issued with %0d outstanding", rd_outstanding);
  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_outstanding == COUNTER_W'(AXI_MAX_OUTSTANDING) |-> !aw_fire || b_fire)
  else $error("axi: write burst issued with %0d outstanding", wr_outstanding);
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding != '0 |-> m_axi_rready)
  else $error("axi: rready low with %0d read bursts outstanding", rd_outstanding);
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding != '0 |-> m_axi_bready)
  else $error("axi: bready low with %0d write bursts outstanding", wr_outstanding);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready}
  ))
  else $error("axi: unknown valid or ready");
`endif

endmodule
