// RAM wrappers under test with a reference array

module dof_ram_bench #(
    parameter int unsigned SP_DEPTH = 200,
    parameter int unsigned RF_DEPTH = 48,
    parameter int unsigned WIDTH = 20
) (
    input  logic        clk,
    output int unsigned sp_checks,
    output int unsigned sp_write_checks,
    output int unsigned sp_errors,
    output int unsigned rf_checks,
    output int unsigned rf_collisions,
    output int unsigned rf_errors
);

  localparam int unsigned SP_ADDR_WIDTH = $clog2(SP_DEPTH);
  localparam int unsigned RF_ADDR_WIDTH = $clog2(RF_DEPTH);
  localparam int unsigned MAX_REPORTS = 5;

  logic                     sp_en;
  logic                     sp_we;
  logic [SP_ADDR_WIDTH-1:0] sp_addr;
  logic [        WIDTH-1:0] sp_wdata;
  logic [        WIDTH-1:0] sp_rdata;
  logic                     rf_we;
  logic [RF_ADDR_WIDTH-1:0] rf_waddr;
  logic [        WIDTH-1:0] rf_wdata;
  logic                     rf_re;
  logic [RF_ADDR_WIDTH-1:0] rf_raddr;
  logic [        WIDTH-1:0] rf_rdata;

  logic [        WIDTH-1:0] sp_model    [SP_DEPTH];
  logic                     sp_known    [SP_DEPTH];
  logic [        WIDTH-1:0] rf_model    [RF_DEPTH];
  logic                     rf_known    [RF_DEPTH];
  logic                     sp_pending;
  logic [        WIDTH-1:0] sp_expected;
  logic                     rf_pending;
  logic [        WIDTH-1:0] rf_expected;

  dof_sp_ram #(
      .DEPTH(SP_DEPTH),
      .WIDTH(WIDTH)
  ) u_sp_ram (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  dof_rf_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(WIDTH)
  ) u_rf_1r1w (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  // Start idle with an empty reference
  initial begin
    sp_en = 1'b0;
    sp_we = 1'b0;
    rf_we = 1'b0;
    rf_re = 1'b0;
    sp_pending = 1'b0;
    rf_pending = 1'b0;
    sp_checks = 0;
    sp_write_checks = 0;
    sp_errors = 0;
    rf_checks = 0;
    rf_collisions = 0;
    rf_errors = 0;
    for (int unsigned index = 0; index < SP_DEPTH; index++) sp_known[index] = 1'b0;
    for (int unsigned index = 0; index < RF_DEPTH; index++) rf_known[index] = 1'b0;
  end

  always @(posedge clk) begin
    automatic
    logic [RF_ADDR_WIDTH-1:0]
    write_address = RF_ADDR_WIDTH'($urandom_range(
        RF_DEPTH - 1
    ));

    // Compare the reads of the last edge
    if (sp_pending && sp_rdata != sp_expected) begin
      sp_errors++;
      if (sp_errors <= MAX_REPORTS)
        $display("[%0t] sp_ram: ERROR rdata %0h, expected %0h", $time, sp_rdata, sp_expected);
    end
    if (rf_pending && rf_rdata != rf_expected) begin
      rf_errors++;
      if (rf_errors <= MAX_REPORTS)
        $display("[%0t] rf_1r1w: ERROR rdata %0h, expected %0h", $time, rf_rdata, rf_expected);
    end

    // Apply this edge's accesses to the reference, reads before writes
    sp_pending  = sp_en && sp_known[sp_addr];
    sp_expected = sp_model[sp_addr];
    if (sp_pending) sp_checks++;
    if (sp_pending && sp_we) sp_write_checks++;
    if (sp_en && sp_we) begin
      sp_model[sp_addr] = sp_wdata;
      sp_known[sp_addr] = 1'b1;
    end
    rf_pending  = rf_re && rf_known[rf_raddr];
    rf_expected = rf_model[rf_raddr];
    if (rf_pending) rf_checks++;
    if (rf_pending && rf_we && rf_waddr == rf_raddr) rf_collisions++;
    if (rf_we) begin
      rf_model[rf_waddr] = rf_wdata;
      rf_known[rf_waddr] = 1'b1;
    end

    // Drive the next accesses
    sp_en <= $urandom_range(99) < 70;
    sp_we <= $urandom_range(99) < 40;
    sp_addr <= SP_ADDR_WIDTH'($urandom_range(SP_DEPTH - 1));
    sp_wdata <= WIDTH'($urandom);
    rf_we <= $urandom_range(99) < 50;
    rf_waddr <= write_address;
    rf_wdata <= WIDTH'($urandom);
    rf_re <= $urandom_range(99) < 60;
    rf_raddr <= ($urandom_range(
        99
    ) < 20) ? write_address : RF_ADDR_WIDTH'($urandom_range(
        RF_DEPTH - 1
    ));
  end

endmodule
