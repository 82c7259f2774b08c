// AXI4 read memory model

module dof_rdma_axi_mem
  import dof_pkg::*;
  import dof_rdma_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,

    // Settings
    input int unsigned latency_min,
    input int unsigned latency_max,
    input int unsigned arready_percent,
    input int unsigned rvalid_percent,

    // Results
    output int unsigned errors,
    output int unsigned outstanding,
    output int unsigned max_outstanding,
    output int unsigned bursts,
    output int unsigned beats
);

  typedef struct {
    longint unsigned address;
    int unsigned     length;
    longint unsigned due;
  } burst_t;

  localparam int unsigned MAX_REPORTS = 10;

  burst_t          queue      [$];
  int unsigned     beat_index;
  longint unsigned cycle;
  int unsigned     reports;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic report(string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      $display("[%0t] axi_mem: ERROR %s", $time, message);
      reports++;
    end
  endtask

  // Check a read address
  task automatic check_address();
    longint unsigned first_beat;
    if (arid != '0 || arsize != 3'd4 || arburst != 2'b01 || arcache != 4'b0011 || arprot != '0) begin
      report($sformatf(
             "AR fields id %0d size %0d burst %0d cache %0h prot %0d",
             arid,
             arsize,
             arburst,
             arcache,
             arprot
             ));
    end
    if (araddr[3:0] != '0) begin
      report($sformatf("AR address %0h not 16-byte aligned", araddr));
    end
    if (arlen > 8'd15) begin
      report($sformatf("ARLEN %0d above 15", arlen));
    end
    first_beat = longint'(araddr) >> 4;
    if ((first_beat >> 8) != ((first_beat + longint'(arlen)) >> 8)) begin
      report($sformatf("burst at %0h of %0d beats crosses 4 KB", araddr, arlen + 1));
    end
  endtask

  // Serve the channels
  always @(posedge clk) begin
    automatic longint unsigned latency;
    automatic longint unsigned address;
    cycle++;
    if (!rst_n) begin
      queue.delete();
      beat_index = 0;
      outstanding <= 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      if (rvalid && !rready) begin
        report("read beat refused");
      end
      if (rvalid && rready) begin
        beats++;
        if (beat_index == queue[0].length - 1) begin
          void'(queue.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
      if (arvalid && arready) begin
        check_address();
        latency = longint'(latency_min) + longint'($urandom % (latency_max - latency_min + 1));
        if (latency == 0) begin
          latency = 1;
        end
        queue.push_back('{address: longint'(araddr), length: int'(arlen) + 1,
                        due: cycle + latency});
        bursts++;
      end
      outstanding <= queue.size();
      if (queue.size() > max_outstanding) begin
        max_outstanding <= queue.size();
      end

      // Offer the next beat
      if (!rvalid || rready) begin
        if (queue.size() != 0 && queue[0].due <= cycle && chance(rvalid_percent)) begin
          address = queue[0].address + 16 * longint'(beat_index);
          rvalid <= 1'b1;
          rlast  <= beat_index == queue[0].length - 1;
          for (int unsigned i = 0; i < 16; i++) begin
            rdata[8*i+:8] <= mem_byte(address + i);
          end
          if (is_bad(address)) begin
            rresp <= bad_resp(address);
          end else begin
            rresp <= chance(5) ? 2'b01 : 2'b00;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end
      arready <= chance(arready_percent);
    end
  end

  assign rid = '0;

  initial begin
    errors = 0;
    max_outstanding = 0;
    bursts = 0;
    beats = 0;
    reports = 0;
    cycle = 0;
  end

endmodule
