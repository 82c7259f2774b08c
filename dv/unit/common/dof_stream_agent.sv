// Stream source, sink and scoreboard

module dof_stream_agent #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned CAPACITY = 4,
    parameter int unsigned COUNT_WIDTH = 3,
    parameter bit HAS_COUNT = 1'b1,
    parameter string NAME = "stream"
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  int unsigned                   valid_percent,
    input  int unsigned                   ready_percent,
    input  logic                          produce,
    input  logic                          clear,
    output int unsigned                   pushes,
    output int unsigned                   pops,
    output int unsigned                   errors,
    output int unsigned                   max_occupancy,
    output int unsigned                   occupancy,
    output logic                          in_valid,
    input  logic                          in_ready,
    output logic        [      WIDTH-1:0] in_data,
    input  logic                          out_valid,
    output logic                          out_ready,
    input  logic        [      WIDTH-1:0] out_data,
    input  logic        [COUNT_WIDTH-1:0] count
);

  localparam int unsigned MAX_REPORTS = 5;

  logic [WIDTH-1:0] model[$];
  logic in_reset;
  int unsigned reported;

  // Start with no reset history
  // The in-reset checks need one earlier edge in reset, and there is none at the first edge.
  initial begin
    in_reset = 1'b0;
    reported = 0;
  end

  always @(posedge clk) begin
    automatic int unsigned new_errors = 0;
    automatic int unsigned new_pushes = 0;
    automatic int unsigned new_pops = 0;
    automatic string message = "";

    in_reset <= !rst_n;

    // Score the cycle
    if (!rst_n) begin
      if (in_reset && in_valid && in_ready) begin
        new_errors++;
        message = "input accepted in reset";
      end
      if (in_reset && out_valid) begin
        new_errors++;
        message = "output valid in reset";
      end
      model.delete();
    end else begin
      if (HAS_COUNT && int'(count) != model.size()) begin
        new_errors++;
        message = $sformatf("count %0d, expected %0d", count, model.size());
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          new_errors++;
          message = "output taken while empty";
        end else begin
          if (out_data != model[0]) begin
            new_errors++;
            message = $sformatf("data %0h, expected %0h", out_data, model[0]);
          end
          void'(model.pop_front());
        end
        new_pops = 1;
      end
      if (in_valid && in_ready) begin
        if (model.size() >= CAPACITY) begin
          new_errors++;
          message = "input accepted while full";
        end
        model.push_back(in_data);
        new_pushes = 1;
      end
    end

    // Report the first errors
    if (new_errors != 0 && reported < MAX_REPORTS) begin
      $display("[%0t] %s: ERROR %s", $time, NAME, message);
      reported <= reported + 1;
    end

    // Keep statistics
    occupancy <= model.size();
    if (clear) begin
      pushes <= new_pushes;
      pops <= new_pops;
      errors <= new_errors;
      max_occupancy <= model.size();
    end else begin
      pushes <= pushes + new_pushes;
      pops   <= pops + new_pops;
      errors <= errors + new_errors;
      if (model.size() > max_occupancy) max_occupancy <= model.size();
    end

    // Drive the source, holding an offered word until taken
    if (!in_valid || in_ready) begin
      in_valid <= produce && ($urandom_range(99) < valid_percent);
      in_data  <= WIDTH'($urandom);
    end

    // Drive the sink
    out_ready <= $urandom_range(99) < ready_percent;
  end

endmodule
