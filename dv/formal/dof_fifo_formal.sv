// FIFO formal harness

module dof_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CHECK_WIDTH = (WIDTH < 4) ? WIDTH : 4,
    parameter bit INDUCTION = 1'b0,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam bit USE_RAM = (DEPTH * WIDTH > 4096) && (DEPTH > 4)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track_first,
    input logic             track_second
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  dof_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Start in reset
  logic reset_seen;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) reset_seen || !rst_n);

  logic checking;
  logic after_reset;
  assign checking = reset_seen && rst_n;

  always_ff @(posedge clk) begin
    after_reset <= !rst_n;
  end

  // Count transfers
  logic push;
  logic pop;
  logic [COUNT_WIDTH:0] held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + (COUNT_WIDTH + 1)'(push) - (COUNT_WIDTH + 1)'(pop);
    end
  end

  // Follow two tracked words
  // The first word is any accepted word, the second any word accepted after it. Each keeps the
  // number of words ahead of it, so its exit is known and its value can be compared there.
  logic first_in;
  logic second_in;
  logic first_out;
  logic second_out;
  logic [CHECK_WIDTH-1:0] first_value;
  logic [CHECK_WIDTH-1:0] second_value;
  logic [COUNT_WIDTH:0] first_ahead;
  logic [COUNT_WIDTH:0] second_ahead;
  logic first_leaves;
  logic second_leaves;
  logic [COUNT_WIDTH:0] ahead_now;

  assign ahead_now = held - (COUNT_WIDTH + 1)'(pop);
  assign first_leaves = first_in && pop && first_ahead == '0;
  assign second_leaves = second_in && pop && second_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_in   <= 1'b0;
      second_in  <= 1'b0;
      first_out  <= 1'b0;
      second_out <= 1'b0;
    end else begin
      if (push && track_first && !first_in && !first_out) begin
        first_in <= 1'b1;
        first_value <= in_data[CHECK_WIDTH-1:0];
        first_ahead <= ahead_now;
      end else if (first_in && pop) begin
        first_ahead <= first_ahead - (COUNT_WIDTH + 1)'(1);
        if (first_leaves) begin
          first_in  <= 1'b0;
          first_out <= 1'b1;
        end
      end
      if (push && track_second && (first_in || first_out) && !second_in && !second_out) begin
        second_in <= 1'b1;
        second_value <= in_data[CHECK_WIDTH-1:0];
        second_ahead <= ahead_now;
      end else if (second_in && pop) begin
        second_ahead <= second_ahead - (COUNT_WIDTH + 1)'(1);
        if (second_leaves) begin
          second_in  <= 1'b0;
          second_out <= 1'b1;
        end
      end
    end
  end

  // Check count bounds and flags
  assert property (@(posedge clk) !checking || count <= COUNT_WIDTH'(DEPTH));
  assert property (@(posedge clk) !checking || (COUNT_WIDTH + 1)'(count) == held);

  // Check the head flag
  // A buffer held in a macro shows its head at most three cycles after it holds an entry.
  if (USE_RAM) begin : g_ram_head
    logic [1:0] hidden_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || out_valid || count == '0) begin
        hidden_cycles <= '0;
      end else if (hidden_cycles != 2'd3) begin
        hidden_cycles <= hidden_cycles + 2'd1;
      end
    end

    assert property (@(posedge clk) !checking || !out_valid || count != '0);
    assert property (@(posedge clk) !checking || hidden_cycles != 2'd3 || out_valid);
  end else begin : g_flop_head
    assert property (@(posedge clk) !checking || out_valid == (count != '0));
  end

  assert property (@(posedge clk) !checking || in_ready == (count != COUNT_WIDTH'(DEPTH) && !after_reset));
  assert property (@(posedge clk) !checking || !pop || held != '0);
  assert property (@(posedge clk) !checking || !push || held != (COUNT_WIDTH + 1)'(DEPTH));

  // Check that tracked words leave once, in order, unchanged
  assert property (@(posedge clk) !checking || !first_leaves || out_data[CHECK_WIDTH-1:0] == first_value);
  assert property (@(posedge clk) !checking || !second_leaves || out_data[CHECK_WIDTH-1:0] == second_value);
  assert property (@(posedge clk) !checking || !first_in || first_ahead < held);
  assert property (@(posedge clk) !checking || !second_in || second_ahead < held);
  assert property (@(posedge clk) !checking || !(first_in && second_in) || first_ahead < second_ahead);
  assert property (@(posedge clk) !checking || !second_out || first_out);

  // Check stalled outputs hold
  logic stalled_q;
  logic [CHECK_WIDTH-1:0] stalled_data_q;

  always_ff @(posedge clk) begin
    stalled_q <= checking && out_valid && !out_ready;
    stalled_data_q <= out_data[CHECK_WIDTH-1:0];
  end

  assert property (@(posedge clk) !checking || !stalled_q || (out_valid && out_data[CHECK_WIDTH-1:0] == stalled_data_q));

  // Relate the flop buffer to the tracked words
  // These lemmas make the checks above 1-inductive. Each tracked word must sit in the slot as far
  // past the read pointer as it has words ahead of it, and the write pointer as far past it as
  // the buffer holds words.
  if (INDUCTION) begin : g_induction
    localparam int unsigned SLOT_WIDTH = $clog2(2 * DEPTH + 1);

    logic [ SLOT_WIDTH-1:0] read_slot;
    logic [ SLOT_WIDTH-1:0] write_slot;
    logic [ SLOT_WIDTH-1:0] first_slot;
    logic [ SLOT_WIDTH-1:0] second_slot;
    logic [ SLOT_WIDTH-1:0] tail_slot;
    logic [CHECK_WIDTH-1:0] first_stored;
    logic [CHECK_WIDTH-1:0] second_stored;

    assign read_slot = SLOT_WIDTH'(u_fifo.read_pointer);
    assign write_slot = SLOT_WIDTH'(u_fifo.write_pointer);
    assign first_slot = SLOT_WIDTH'((read_slot + SLOT_WIDTH'(first_ahead)) % SLOT_WIDTH'(DEPTH));
    assign second_slot = SLOT_WIDTH'((read_slot + SLOT_WIDTH'(second_ahead)) % SLOT_WIDTH'(DEPTH));
    assign tail_slot = SLOT_WIDTH'((read_slot + SLOT_WIDTH'(count)) % SLOT_WIDTH'(DEPTH));
    assign first_stored = u_fifo.g_flops.storage[first_slot][CHECK_WIDTH-1:0];
    assign second_stored = u_fifo.g_flops.storage[second_slot][CHECK_WIDTH-1:0];

    assert property (@(posedge clk) !checking || !second_in || first_in || first_out);
    assert property (@(posedge clk) !checking || read_slot < SLOT_WIDTH'(DEPTH));
    assert property (@(posedge clk) !checking || write_slot == tail_slot);
    assert property (@(posedge clk) !checking || !first_in || first_stored == first_value);
    assert property (@(posedge clk) !checking || !second_in || second_stored == second_value);
  end

endmodule
