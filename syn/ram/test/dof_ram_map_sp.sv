// Random check of one single-port RAM wrapper

module dof_ram_map_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  dof_sp_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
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
  initial begin
    done = 1'b0;
    errors = 0;
    expected_known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      en = ($urandom % 4) != 0;
      we = ($urandom % 2) != 0;
      addr = ADDR_WIDTH'($urandom % DEPTH);
      wdata = random_word();
      @(posedge clk);
      if (en) begin
        expected = model[addr];
        expected_known = written[addr];
        if (we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
      end
      #1;
      if (expected_known && rdata !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("sp %0dx%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                   expected);
        end
      end
    end
    done = 1'b1;
  end

endmodule
