// Random check of one register file wrapper

module dof_ram_map_rf #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned CYCLES = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic we;
  logic re;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  dof_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // Return a random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Drive random accesses and compare with the model
  // Reads favour the last written address to cover the same-cycle case.
  initial begin
    done = 1'b0;
    errors = 0;
    expected_known = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      we = ($urandom % 2) != 0;
      re = ($urandom % 4) != 0;
      waddr = ADDR_WIDTH'($urandom % DEPTH);
      raddr = (($urandom % 4) == 0) ? waddr : ADDR_WIDTH'($urandom % DEPTH);
      wdata = random_word();
      @(posedge clk);
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
      #1;
      if (expected_known && rdata !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("rf %0dx%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                   expected);
        end
      end
    end
    done = 1'b1;
  end

endmodule
