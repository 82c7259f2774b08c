// Tile memory client port

// A read is answered by rsp_valid exactly LATENCY cycles after its request
// is accepted. The server never stalls a response, so a client issues a read
// only when it can take the answer.
interface dof_mem_port_if #(
    parameter int unsigned AW = 8,
    parameter int unsigned DW = 8
) (
    input logic clk,
    input logic rst_n
);
  logic          req_valid;
  logic          req_ready;
  logic          req_we;
  logic [AW-1:0] req_addr;
  logic [DW-1:0] req_wdata;
  logic          rsp_valid;
  logic [DW-1:0] rsp_rdata;

  modport client(
      output req_valid,
      output req_we,
      output req_addr,
      output req_wdata,
      input req_ready,
      input rsp_valid,
      input rsp_rdata
  );
  modport mon(
      input req_valid,
      input req_we,
      input req_addr,
      input req_wdata,
      input req_ready,
      input rsp_valid,
      input rsp_rdata
  );
  modport server(
      input req_valid,
      input req_we,
      input req_addr,
      input req_wdata,
      output req_ready,
      output rsp_valid,
      output rsp_rdata
  );
endinterface
