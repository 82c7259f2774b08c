// Error log FIFO

module dof_csr_errlog
  import dof_pkg::*;
#(
    localparam int unsigned ENTRY_W = TAG_W + TILE_Y_W + TILE_X_W + 4,
    localparam int unsigned POINTER_W = $clog2(ERRLOG_DEPTH),
    localparam int unsigned LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               append,
    input logic [ENTRY_W-1:0] entry,
    input logic               pop,

    output logic [    ENTRY_W-1:0] head,
    output logic [LOG_COUNT_W-1:0] count,
    output logic [           15:0] lost,
    output logic                   stored,
    output logic                   dropped
);

  localparam logic [LOG_COUNT_W-1:0] FULL_COUNT = LOG_COUNT_W'(ERRLOG_DEPTH);

  logic [ENTRY_W-1:0] storage[ERRLOG_DEPTH];
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic take;

  // Decide the pop and the append
  // A pop in the same cycle makes room, so a full log still stores the new entry then.
  assign take    = pop && count != '0;
  assign stored  = append && (count != FULL_COUNT || take);
  assign dropped = append && !stored;

  assign head    = (count != '0) ? storage[read_pointer] : '0;

  // Move pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
      lost <= '0;
    end else begin
      if (stored) begin
        write_pointer <= write_pointer + POINTER_W'(1);
      end
      if (take) begin
        read_pointer <= read_pointer + POINTER_W'(1);
      end
      if (stored && !take) begin
        count <= count + LOG_COUNT_W'(1);
      end else if (take && !stored) begin
        count <= count - LOG_COUNT_W'(1);
      end
      if (dropped && lost != '1) begin
        lost <= lost + 16'd1;
      end
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (stored) begin
      storage[write_pointer] <= entry;
    end
  end

endmodule
