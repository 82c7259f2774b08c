// Synchronous FIFO

module dof_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);
  localparam int unsigned RAM_MIN_BITS = 4096;
  localparam bit USE_RAM = (DEPTH * WIDTH > RAM_MIN_BITS) && (DEPTH > 4);

  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [COUNT_WIDTH-1:0] count_next;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Count entries
  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + COUNT_WIDTH'(1);
    end else if (pop && !push) begin
      count_next = count - COUNT_WIDTH'(1);
    end
  end

  // Ready is registered and held low in reset, so no transfer is taken in reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      count <= '0;
      in_ready <= 1'b0;
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + POINTER_WIDTH'(1);
      end
      count <= count_next;
      in_ready <= count_next != FULL_COUNT;
    end
  end

  if (USE_RAM) begin : g_ram
    // Large buffers sit in a register-file macro. Its read takes a cycle, so a three-entry
    // prefetch queue in flops holds the head; out_valid therefore trails a push by two cycles.
    localparam int unsigned PREFETCH = 3;

    logic [COUNT_WIDTH-1:0] stored;
    logic read_issue;
    logic read_pending;
    logic [WIDTH-1:0] read_data;
    logic [WIDTH-1:0] prefetch[PREFETCH];
    logic [1:0] prefetch_write;
    logic [1:0] prefetch_read;
    logic [1:0] prefetch_count;

    assign read_issue = (stored != '0) && (2'(prefetch_count) + 2'(read_pending) < 2'(PREFETCH));

    dof_rf_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_storage (
        .clk  (clk),
        .we   (push),
        .waddr(write_pointer),
        .wdata(in_data),
        .re   (read_issue),
        .raddr(read_pointer),
        .rdata(read_data)
    );

    // Track entries still in the macro and fill the prefetch queue
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stored <= '0;
        read_pointer <= '0;
        read_pending <= 1'b0;
        prefetch_write <= '0;
        prefetch_read <= '0;
        prefetch_count <= '0;
      end else begin
        stored <= stored + COUNT_WIDTH'(push) - COUNT_WIDTH'(read_issue);
        if (read_issue) begin
          read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + POINTER_WIDTH'(1);
        end
        read_pending <= read_issue;
        if (read_pending) begin
          prefetch_write <= (prefetch_write == 2'(PREFETCH - 1)) ? '0 : prefetch_write + 2'd1;
        end
        if (pop) begin
          prefetch_read <= (prefetch_read == 2'(PREFETCH - 1)) ? '0 : prefetch_read + 2'd1;
        end
        prefetch_count <= prefetch_count + 2'(read_pending) - 2'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending) begin
        prefetch[prefetch_write] <= read_data;
      end
    end

    assign out_valid = prefetch_count != '0;
    assign out_data  = prefetch[prefetch_read];
  end else begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];

    // Advance the read side
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_pointer <= '0;
        out_valid <= 1'b0;
      end else begin
        if (pop) begin
          read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + POINTER_WIDTH'(1);
        end
        out_valid <= count_next != '0;
      end
    end

    // Store entries
    always_ff @(posedge clk) begin
      if (push) begin
        storage[write_pointer] <= in_data;
      end
    end

    assign out_data = storage[read_pointer];
  end

endmodule
