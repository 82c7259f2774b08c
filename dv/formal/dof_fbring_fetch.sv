// Free check ring fetcher

module dof_out_fbfetch
  import dof_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  abort,
    input logic                  start,
    input logic                  fb_en,
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic [AXI_ADDR_W-1:0] prior_base,
    input logic [  STRIDE_W-1:0] flow_stride,

    dof_stream_if.src check_cmd,

    output logic fetch_context,
    input  logic context_free,
    input  logic slot_free,

    output logic                      allocate,
    output logic [         DIM_W-1:0] first_row,
    output logic [$clog2(TILE_H)-1:0] last_index,
    output logic [         DIM_W-1:0] first_col,

    output logic issue,
    output logic idle
);

  localparam int unsigned INDEX_W = $clog2(TILE_H);

  logic               job;
  logic               fetching;
  logic [INDEX_W-1:0] rows_left;
  logic               unused_inputs;

  assign unused_inputs = ^{width, height, prior_base, flow_stride};

  // Take the tile and the issue times from the harness
  // The harness's free inputs choose when a tile is placed, its rows and when each row goes out.
  // The ring's own context_free and slot_free gate them, as they gate the real fetcher.
  assign allocate = job && !fetching && context_free && !start && !abort &&
      dof_fbring_formal.free_allocate;
  assign issue = fetching && slot_free && !start && !abort && dof_fbring_formal.free_issue;
  assign first_row = dof_fbring_formal.free_first_row;
  assign last_index = dof_fbring_formal.free_last_index;
  assign first_col = '0;

  // Count the rows of the tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job <= 1'b0;
      fetching <= 1'b0;
      fetch_context <= 1'b0;
      rows_left <= '0;
    end else begin
      if (start && fb_en) begin
        job <= 1'b1;
        fetch_context <= 1'b0;
      end
      if (allocate) begin
        fetching  <= 1'b1;
        rows_left <= last_index;
      end
      if (issue) begin
        if (rows_left == '0) begin
          fetching <= 1'b0;
          fetch_context <= !fetch_context;
        end else begin
          rows_left <= rows_left - INDEX_W'(1);
        end
      end
      if (abort) begin
        job <= 1'b0;
        fetching <= 1'b0;
      end
    end
  end

  assign check_cmd.valid = 1'b0;
  assign check_cmd.data = '0;
  assign idle = !fetching;

endmodule
