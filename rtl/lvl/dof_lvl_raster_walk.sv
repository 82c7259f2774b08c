// Raster read-address walker

module dof_lvl_raster_walk
  import dof_pkg::*;
#(
    parameter int unsigned ADDR_W = CFLOW_ADDR_W,
    parameter int unsigned WORD_W = $clog2(L1_W / CFLOW_WORD_PX)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic              start,
    input logic              enable,
    input logic [ADDR_W-1:0] first_addr,
    input logic [WORD_W-1:0] last_word,
    input logic [ ROW_W-1:0] last_row,
    input logic              space,

    output logic             active,
    output logic [ROW_W-1:0] row,

    output logic              req_valid,
    input  logic              req_ready,
    output logic [ADDR_W-1:0] req_addr,
    output logic              req_load,
    output logic              req_accept,
    output logic              req_drop
);

  logic [WORD_W-1:0] word;
  logic [ADDR_W-1:0] next_addr;

  // Gate the next request
  assign req_accept = req_valid && req_ready;
  assign req_load   = active && (!req_valid || req_ready) && !abort && space;
  assign req_drop   = abort && req_valid && !req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      row <= '0;
      word <= '0;
      next_addr <= '0;
      req_valid <= 1'b0;
      req_addr <= '0;
    end else begin
      // Restart at the first word
      if (start) begin
        active <= enable;
        row <= '0;
        word <= '0;
        next_addr <= first_addr;
      end

      // Step through the rows
      if (req_accept || req_drop) begin
        req_valid <= 1'b0;
      end
      if (req_load) begin
        req_valid <= 1'b1;
        req_addr  <= next_addr;
        next_addr <= next_addr + ADDR_W'(1);
        if (word == last_word) begin
          word <= '0;
          row  <= row + ROW_W'(1);
          if (row == last_row) begin
            active <= 1'b0;
          end
        end else begin
          word <= word + WORD_W'(1);
        end
      end

      // Stop on abort
      if (abort) begin
        active <= 1'b0;
      end
    end
  end

endmodule
