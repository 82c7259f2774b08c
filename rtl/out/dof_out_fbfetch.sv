// Check ring row fetcher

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

    // Ring space
    output logic fetch_context,
    input  logic context_free,
    input  logic slot_free,

    // Window of the tile taken into the ring
    output logic                      allocate,
    output logic [         DIM_W-1:0] first_row,
    output logic [$clog2(TILE_H)-1:0] last_index,
    output logic [         DIM_W-1:0] first_col,

    output logic issue,
    output logic idle
);

  localparam int unsigned INDEX_W = $clog2(TILE_H);
  localparam int unsigned PAIR_W = $clog2(TILE_W / 2);
  localparam logic [DIM_W-1:0] FRAME_HALO = DIM_W'(HALO);
  localparam logic [DIM_W-1:0] WINDOW_BOTTOM = DIM_W'(CORE_H + HALO - 1);
  localparam logic [DIM_W-1:0] WINDOW_RIGHT = DIM_W'(CORE_W + HALO - 1);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_CONTEXT,
    STATE_BOUNDS,
    STATE_WINDOW,
    STATE_SIZE,
    STATE_ALLOCATE,
    STATE_ROW,
    STATE_NEXT_TILE
  } state_e;

  state_e                   state;

  // Job geometry
  logic    [     DIM_W-1:0] width_last;
  logic    [     DIM_W-1:0] height_last;

  // Tile and window
  logic    [  TILE_X_W-1:0] tile_x;
  logic    [  TILE_Y_W-1:0] tile_y;
  logic    [     DIM_W-1:0] tile_top;
  logic    [     DIM_W-1:0] tile_left;
  logic    [     DIM_W-1:0] window_bottom;
  logic    [     DIM_W-1:0] window_right;
  logic    [     DIM_W-1:0] next_top;
  logic    [     DIM_W-1:0] next_left;
  logic    [     DIM_W-1:0] last_row;
  logic    [     DIM_W-1:0] last_col;
  logic                     last_column;
  logic                     last_band;
  logic    [      PAIR_W:0] row_pairs;
  logic    [     DIM_W-1:0] row;

  // Row address
  logic    [AXI_ADDR_W-1:0] address;
  logic                     address_place;
  logic                     address_step;
  logic                     address_ready;

  logic                     command_valid;
  rd_cmd_t                  command;
  logic                     command_free;

  assign command_free = !command_valid || check_cmd.ready;
  assign issue = state == STATE_ROW && command_free && slot_free && address_ready && !abort;
  assign allocate = state == STATE_ALLOCATE && !abort;

  // Step the row address
  assign address_place = state == STATE_SIZE;
  assign address_step = issue && row != last_row;

  dof_out_address u_address (
      .clk    (clk),
      .rst_n  (rst_n),
      .abort  (abort),
      .base   (prior_base),
      .stride (flow_stride),
      .row    (first_row),
      .col    (first_col),
      .place  (address_place),
      .step   (address_step),
      .address(address),
      .ready  (address_ready)
  );

  // Walk the tiles and issue one command per window row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      width_last <= '0;
      height_last <= '0;
      tile_x <= '0;
      tile_y <= '0;
      tile_top <= '0;
      tile_left <= '0;
      window_bottom <= '0;
      window_right <= '0;
      next_top <= '0;
      next_left <= '0;
      first_row <= '0;
      last_row <= '0;
      first_col <= '0;
      last_col <= '0;
      last_column <= 1'b0;
      last_band <= 1'b0;
      last_index <= '0;
      row_pairs <= '0;
      row <= '0;
      fetch_context <= 1'b0;
      command_valid <= 1'b0;
      command <= '0;
    end else begin
      if (check_cmd.ready) begin
        command_valid <= 1'b0;
      end

      unique case (state)
        STATE_IDLE: begin
          if (start && fb_en) begin
            width_last <= width - DIM_W'(1);
            height_last <= height - DIM_W'(1);
            tile_x <= '0;
            tile_y <= '0;
            fetch_context <= 1'b0;
            state <= STATE_CONTEXT;
          end
        end

        // Wait for the tile's context, then place the tile
        STATE_CONTEXT: begin
          if (context_free) begin
            tile_top <= (DIM_W'(tile_y) << 7) + (DIM_W'(tile_y) << 5);
            tile_left <= (DIM_W'(tile_x) << 8) - (DIM_W'(tile_x) << 5);
            state <= STATE_BOUNDS;
          end
        end

        STATE_BOUNDS: begin
          first_row <= (tile_y == '0) ? '0 : tile_top - FRAME_HALO;
          first_col <= (tile_x == '0) ? '0 : tile_left - FRAME_HALO;
          window_bottom <= tile_top + WINDOW_BOTTOM;
          window_right <= tile_left + WINDOW_RIGHT;
          next_top <= tile_top + DIM_W'(CORE_H);
          next_left <= tile_left + DIM_W'(CORE_W);
          state <= STATE_WINDOW;
        end

        // Clip the window to the frame
        STATE_WINDOW: begin
          last_row <= (window_bottom < height_last) ? window_bottom : height_last;
          last_col <= (window_right < width_last) ? window_right : width_last;
          last_column <= next_left > width_last;
          last_band <= next_top > height_last;
          state <= STATE_SIZE;
        end

        STATE_SIZE: begin
          last_index <= INDEX_W'(last_row - first_row);
          row_pairs <= (PAIR_W + 1)'((last_col - first_col) >> 1) + (PAIR_W + 1)'(1);
          row <= first_row;
          state <= STATE_ALLOCATE;
        end

        STATE_ALLOCATE: begin
          state <= STATE_ROW;
        end

        // Issue a row once its ring slot and its address are ready
        STATE_ROW: begin
          if (issue) begin
            command_valid <= 1'b1;
            command.stream <= STREAM_CHECK;
            command.tx <= tile_x;
            command.ty <= tile_y;
            command.base <= address;
            command.row_bytes <= 16'({row_pairs, 4'b0000});
            command.rows <= (ROW_W + 1)'(1);
            command.stride <= (STRIDE_W + 2)'(flow_stride);
            if (row == last_row) begin
              state <= STATE_NEXT_TILE;
            end else begin
              row <= row + DIM_W'(1);
            end
          end
        end

        // Step in raster order
        STATE_NEXT_TILE: begin
          fetch_context <= !fetch_context;
          if (last_column) begin
            tile_x <= '0;
            tile_y <= tile_y + TILE_Y_W'(1);
          end else begin
            tile_x <= tile_x + TILE_X_W'(1);
          end
          state <= (last_column && last_band) ? STATE_IDLE : STATE_CONTEXT;
        end
      endcase

      // Stop fetching on abort
      if (abort) begin
        command_valid <= 1'b0;
        state <= STATE_IDLE;
      end
    end
  end

  assign check_cmd.valid = command_valid;
  assign check_cmd.data = command;

  assign idle = state == STATE_IDLE && !command_valid;

endmodule
