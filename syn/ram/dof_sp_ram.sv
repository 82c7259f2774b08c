// Single-port RAM wrapper for synthesis

module dof_sp_ram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // Macro shapes
  // Areas are the Liberty figures in square microns, rounded up.
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned SHAPES = 6;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{256, 2048, 256, 256, 128, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{256, 39, 32, 34, 64, 256};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{2752, 3354, 344, 366, 344, 1518};

  function automatic int unsigned tiled_area(input int unsigned shape);
    return ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
        ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]) * SHAPE_AREA[shape];
  endfunction

  // Pick the shape of least total area
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      if (tiled_area(shape) < tiled_area(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  // Tile the array
  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned MACROS = (DEPTH * WIDTH <= FLOP_BITS) ? 0 : ROWS * COLUMNS;

  // Report the array
  // The memory report elaborates with DOF_RAM_REPORT defined, because the Yosys front end does
  // not take elaboration tasks. A count of zero macros means the array is kept in flops.
`ifdef DOF_RAM_REPORT
  $info("ram %m %0d x %0d, %0d bits, %0d fakeram7_%0dx%0d", DEPTH, WIDTH, DEPTH * WIDTH, MACROS,
        MACRO_DEPTH, MACRO_WIDTH);
`endif

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Access the array
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory[addr] <= wdata;
        end
        rdata <= memory[addr];
      end
    end
  end else begin : g_macros
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [COLUMNS*MACRO_WIDTH-1:0] padded_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata[ROWS];

    // Split the address into row and macro address
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
      assign row = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_WIDTH'(addr);
      assign row = '0;
    end
    assign padded_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);

    // Select the read row
    // The row is registered with en, so rdata holds while en is low as the macros do.
    always_ff @(posedge clk) begin
      if (en) begin
        read_row <= row;
      end
    end
    assign rdata = WIDTH'(row_rdata[read_row]);

    // Place the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = en && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;
        assign macro_wdata = padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end
  end

endmodule
