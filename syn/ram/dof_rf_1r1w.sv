// One-read one-write register file wrapper for synthesis

module dof_rf_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  // Macro shapes
  // Areas are the Liberty figures in square microns, rounded up.
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{276, 230, 83};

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
  $info("ram %m %0d x %0d, %0d bits, %0d fakeregfile_%0dx%0d", DEPTH, WIDTH, DEPTH * WIDTH, MACROS,
        MACRO_DEPTH, MACRO_WIDTH);
`endif

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    // Read port
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= memory[raddr];
      end
    end
  end else begin : g_macros
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] last_read_row;
    logic [COLUMNS*MACRO_WIDTH-1:0] padded_wdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] row_rdata[ROWS];

    // Split the addresses into row and macro address
    if (ROWS > 1) begin : g_rows
      assign macro_waddr = waddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_WIDTH-1:0];
      assign write_row = waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign read_row = raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_one_row
      assign macro_waddr = MACRO_ADDR_WIDTH'(waddr);
      assign macro_raddr = MACRO_ADDR_WIDTH'(raddr);
      assign write_row = '0;
      assign read_row = '0;
    end
    assign padded_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);

    // Select the read row
    // The row is registered with re, so rdata holds while re is low as the macros do.
    always_ff @(posedge clk) begin
      if (re) begin
        last_read_row <= read_row;
      end
    end
    assign rdata = WIDTH'(row_rdata[last_read_row]);

    // Place the macros
    // The write mask is not used, so every bit of a macro word is written.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_select;
      logic read_select;
      assign write_select = we && (write_row == ROW_WIDTH'(r));
      assign read_select  = re && (read_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;
        assign macro_wdata = padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata)
            );
          end
        endcase
      end
    end
  end

endmodule
