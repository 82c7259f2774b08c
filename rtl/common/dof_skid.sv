// Two-entry skid buffer

module dof_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             skid_valid_next;
  logic             out_load;
  logic             push;

  assign push = in_valid && in_ready;
  assign out_load = !out_valid || out_ready;

  // Fill the skid entry
  // The skid entry fills only when the output entry is stalled, and empties into the output
  // entry as soon as that one is taken.
  always_comb begin
    skid_valid_next = skid_valid;
    if (out_load) begin
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end
  end

  // Update flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
      out_valid  <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      skid_valid <= skid_valid_next;
      if (out_load) begin
        out_valid <= skid_valid || push;
      end
      in_ready <= !skid_valid_next;
    end
  end

  // Move data
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    if (!out_load && push) begin
      skid_data <= in_data;
    end
  end

endmodule
