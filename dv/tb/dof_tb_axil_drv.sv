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

  // Handshake cycle, for ordering the handshakes of overlapping accesses
  longint unsigned cycle;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Channel handshakes
  // Each step starts just after a falling edge and presents its channel without a gap. It returns
  // the cycle of its handshake.
  typedef enum {
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_B,
    CHANNEL_AR,
    CHANNEL_R
  } channel_t;

  function automatic logic handshake_input(input channel_t channel);
    case (channel)
      CHANNEL_AW: return awready;
      CHANNEL_W:  return wready;
      CHANNEL_B:  return bvalid;
      CHANNEL_AR: return arready;
      default:    return rvalid;
    endcase
  endfunction

  // Wait in the low phase for the channel's ready or response valid
  task automatic wait_for(input channel_t channel);
    forever begin
      #SETTLE;
      if (handshake_input(channel)) break;
      @(negedge clk);
    end
  endtask

  // Start an access once its gaps are drawn and reset has ended
  task automatic begin_access();
    immediate = 1'b0;
    while (!rst_n) @(negedge clk);
  endtask

  task automatic send_write_address(input logic [AXIL_ADDR_W-1:0] addr,
                                    output longint unsigned taken);
    awvalid = 1'b1;
    awaddr  = addr;
    awprot  = 3'b000;
    wait_for(CHANNEL_AW);
    taken = cycle;
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_write_data(input logic [AXIL_DATA_W-1:0] data, input logic [3:0] strb,
                                 output longint unsigned taken);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    wait_for(CHANNEL_W);
    taken = cycle;
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic send_read_address(input logic [AXIL_ADDR_W-1:0] addr,
                                   output longint unsigned taken);
    arvalid = 1'b1;
    araddr  = addr;
    arprot  = 3'b000;
    wait_for(CHANNEL_AR);
    taken = cycle;
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic accept_write_response(output logic [1:0] resp, output longint unsigned taken);
    bready = 1'b1;
    wait_for(CHANNEL_B);
    resp  = bresp;
    taken = cycle;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic accept_read_data(output logic [AXIL_DATA_W-1:0] data, output logic [1:0] resp,
                                  output longint unsigned taken);
    rready = 1'b1;
    wait_for(CHANNEL_R);
    data  = rdata;
    resp  = rresp;
    taken = cycle;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Hold the response ready low for a number of cycles after the response is offered
  task automatic take_write_response(input int unsigned hold, output logic [1:0] resp,
                                     output longint unsigned taken);
    wait_for(CHANNEL_B);
    repeat (hold) @(negedge clk);
    accept_write_response(resp, taken);
  endtask

  task automatic take_read_data(input int unsigned hold, output logic [AXIL_DATA_W-1:0] data,
                                output logic [1:0] resp, output longint unsigned taken);
    wait_for(CHANNEL_R);
    repeat (hold) @(negedge clk);
    accept_read_data(data, resp, taken);
  endtask

  // Single accesses
  // Address and data phases run on their own timing.
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    int unsigned address_gap = gap();
    int unsigned data_gap = gap();
    int unsigned ready_gap = response_gap();
    longint unsigned address_taken;
    longint unsigned data_taken;
    longint unsigned response_taken;
    begin_access();
    fork
      begin
        repeat (address_gap) @(negedge clk);
        send_write_address(addr, address_taken);
      end
      begin
        repeat (data_gap) @(negedge clk);
        send_write_data(data, strb, data_taken);
      end
      begin
        repeat (ready_gap) @(negedge clk);
        accept_write_response(resp, response_taken);
      end
    join
    writes++;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      output logic [1:0] resp);
    int unsigned address_gap = gap();
    int unsigned ready_gap = response_gap();
    longint unsigned address_taken;
    longint unsigned data_taken;
    begin_access();
    fork
      begin
        repeat (address_gap) @(negedge clk);
        send_read_address(addr, address_taken);
      end
      begin
        repeat (ready_gap) @(negedge clk);
        accept_read_data(data, resp, data_taken);
      end
    join
    reads++;
  endtask

  // Read without gaps and return the cycles of both handshakes
  // A read that follows at once presents its address in the cycle after this read's data is taken.
  task automatic read_timed(input logic [AXIL_ADDR_W-1:0] addr,
                            output logic [AXIL_DATA_W-1:0] data, output logic [1:0] resp,
                            output longint unsigned address_taken,
                            output longint unsigned data_taken);
    begin_access();
    fork
      send_read_address(addr, address_taken);
      accept_read_data(data, resp, data_taken);
    join
    reads++;
  endtask

  // Present a write and a read in the same cycle
  task automatic write_and_read(input logic [AXIL_ADDR_W-1:0] write_addr,
                                input logic [AXIL_DATA_W-1:0] write_data,
                                input logic [AXIL_ADDR_W-1:0] read_addr,
                                output logic [1:0] write_resp, output logic [AXIL_DATA_W-1:0] data,
                                output logic [1:0] read_resp, output longint unsigned taken[3]);
    longint unsigned address_taken;
    longint unsigned data_taken;
    longint unsigned read_taken;
    longint unsigned response_taken;
    longint unsigned read_data_taken;
    begin_access();
    fork
      send_write_address(write_addr, address_taken);
      send_write_data(write_data, 4'hF, data_taken);
      send_read_address(read_addr, read_taken);
      take_write_response(0, write_resp, response_taken);
      take_read_data(0, data, read_resp, read_data_taken);
    join
    taken = '{address_taken, data_taken, read_taken};
    writes++;
    reads++;
  endtask

  // Present a second write while the first one's response is held
  // The second address and data follow the first ones at once. The returned cycles are those of
  // the first response and of the second address and data.
  task automatic write_pair(input logic [AXIL_ADDR_W-1:0] addr[2],
                            input logic [AXIL_DATA_W-1:0] data[2], input int unsigned hold,
                            output logic [1:0] resp[2], output longint unsigned taken[3]);
    longint unsigned address_taken[2];
    longint unsigned data_taken[2];
    longint unsigned response_taken[2];
    begin_access();
    fork
      begin
        send_write_address(addr[0], address_taken[0]);
        send_write_address(addr[1], address_taken[1]);
      end
      begin
        send_write_data(data[0], 4'hF, data_taken[0]);
        send_write_data(data[1], 4'hF, data_taken[1]);
      end
      begin
        take_write_response(hold, resp[0], response_taken[0]);
        take_write_response(0, resp[1], response_taken[1]);
      end
    join
    taken = '{response_taken[0], address_taken[1], data_taken[1]};
    writes += 2;
  endtask

  // Present a second read while the first one's data is held
  task automatic read_pair(input logic [AXIL_ADDR_W-1:0] addr[2], input int unsigned hold,
                           output logic [AXIL_DATA_W-1:0] data[2], output logic [1:0] resp[2],
                           output longint unsigned taken[2]);
    longint unsigned address_taken[2];
    longint unsigned data_taken[2];
    begin_access();
    fork
      begin
        send_read_address(addr[0], address_taken[0]);
        send_read_address(addr[1], address_taken[1]);
      end
      begin
        take_read_data(hold, data[0], resp[0], data_taken[0]);
        take_read_data(0, data[1], resp[1], data_taken[1]);
      end
    join
    taken = '{data_taken[0], address_taken[1]};
    reads += 2;
  endtask

  // Leave one part of a write or a read behind, for a reset to find
  task automatic write_address_only(input logic [AXIL_ADDR_W-1:0] addr,
                                    output longint unsigned taken);
    begin_access();
    send_write_address(addr, taken);
  endtask

  task automatic write_data_only(input logic [AXIL_DATA_W-1:0] data, output longint unsigned taken);
    begin_access();
    send_write_data(data, 4'hF, taken);
  endtask

  // Return once the response is offered, with its ready left low
  task automatic write_unanswered(input logic [AXIL_ADDR_W-1:0] addr,
                                  input logic [AXIL_DATA_W-1:0] data);
    longint unsigned address_taken;
    longint unsigned data_taken;
    begin_access();
    fork
      send_write_address(addr, address_taken);
      send_write_data(data, 4'hF, data_taken);
    join
    wait_for(CHANNEL_B);
    @(negedge clk);
  endtask

  task automatic read_unanswered(input logic [AXIL_ADDR_W-1:0] addr);
    longint unsigned address_taken;
    begin_access();
    send_read_address(addr, address_taken);
    wait_for(CHANNEL_R);
    @(negedge clk);
  endtask

endmodule
