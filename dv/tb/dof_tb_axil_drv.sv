// AXI4-Lite register driver

module dof_tb_axil_drv
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                   awvalid,
    input  logic                   awready,
    output logic [AXIL_ADDR_W-1:0] awaddr,
    output logic [            2:0] awprot,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [AXIL_DATA_W-1:0] wdata,
    output logic [            3:0] wstrb,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [            1:0] bresp,
    output logic                   arvalid,
    input  logic                   arready,
    output logic [AXIL_ADDR_W-1:0] araddr,
    output logic [            2:0] arprot,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [AXIL_DATA_W-1:0] rdata,
    input  logic [            1:0] rresp
);

  // Random gaps before each channel, in cycles
  int unsigned gap_max = 3;
  int unsigned random_state = 32'h2545_f491;

  // Present the next access without a gap
  bit immediate = 1'b0;

  // Completed accesses
  int unsigned writes = 0;
  int unsigned reads = 0;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  function automatic void set_seed(input int unsigned seed);
    random_state = (seed == 0) ? 32'h2545_f491 : seed ^ 32'h5bd1_e995;
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned gap();
    return immediate ? 0 : next_random() % (gap_max + 1);
  endfunction

  // Response ready comes before or after the response, to exercise its hold rules
  function automatic int unsigned response_gap();
    return immediate ? 0 : next_random() % (2 * gap_max + 3);
  endfunction

  // Every change is made on the falling edge and every ready or valid input is sampled
  // a little later in the low phase, once the design's combinational paths have settled.
  // A handshake seen there completes on the next rising edge.
  localparam time SETTLE = 100ps;

  // Address and data phases run on their own timing
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    int unsigned address_gap = gap();
    int unsigned data_gap = gap();
    int unsigned ready_gap = response_gap();
    immediate = 1'b0;
    while (!rst_n) @(negedge clk);
    fork
      begin
        repeat (address_gap) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        awprot  = 3'b000;
        #SETTLE;
        while (!awready) begin
          @(negedge clk);
          #SETTLE;
        end
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        repeat (data_gap) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        #SETTLE;
        while (!wready) begin
          @(negedge clk);
          #SETTLE;
        end
        @(negedge clk);
        wvalid = 1'b0;
      end
      begin
        repeat (ready_gap) @(negedge clk);
        bready = 1'b1;
        #SETTLE;
        while (!bvalid) begin
          @(negedge clk);
          #SETTLE;
        end
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
    writes++;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      output logic [1:0] resp);
    int unsigned address_gap = gap();
    int unsigned ready_gap = response_gap();
    immediate = 1'b0;
    while (!rst_n) @(negedge clk);
    fork
      begin
        repeat (address_gap) @(negedge clk);
        arvalid = 1'b1;
        araddr  = addr;
        arprot  = 3'b000;
        #SETTLE;
        while (!arready) begin
          @(negedge clk);
          #SETTLE;
        end
        @(negedge clk);
        arvalid = 1'b0;
      end
      begin
        repeat (ready_gap) @(negedge clk);
        rready = 1'b1;
        #SETTLE;
        while (!rvalid) begin
          @(negedge clk);
          #SETTLE;
        end
        data = rdata;
        resp = rresp;
        @(negedge clk);
        rready = 1'b0;
      end
    join
    reads++;
  endtask

endmodule
