// Tile window geometry

module dof_tile_geom
  import dof_pkg::*;
(
    input logic clk,

    input logic [DIM_W-1:0] width,
    input logic [DIM_W-1:0] height,
    input logic [DIM_W-1:0] core_x,
    input logic [DIM_W-1:0] core_y,
    input logic             first_col,
    input logic             first_row,

    // In-frame bounds and core counts of every level, padded coordinates
    output logic [LEVELS-1:0][  COL_W-1:0] col_first,
    output logic [LEVELS-1:0][  COL_W-1:0] col_last,
    output logic [LEVELS-1:0][  ROW_W-1:0] row_first,
    output logic [LEVELS-1:0][  ROW_W-1:0] row_last,
    output logic [LEVELS-1:0][COUNT_W-1:0] core_count,

    // L0 window in the frame
    output logic [DIM_W-1:0] frame_x,
    output logic [DIM_W-1:0] frame_y,
    output logic [  COL_W:0] columns,
    output logic [  ROW_W:0] rows,
    output logic [  ROW_W:0] rows_below
);

  localparam int unsigned EXT_W = DIM_W + 2;

  logic [LEVELS-1:0][EXT_W-1:0] col_reach_q;
  logic [LEVELS-1:0][EXT_W-1:0] row_reach_q;
  logic [LEVELS-1:0][EXT_W-1:0] core_cols_reach_q;
  logic [LEVELS-1:0][EXT_W-1:0] core_rows_reach_q;
  logic first_col_q;
  logic first_row_q;
  logic [DIM_W-1:0] frame_x_q;
  logic [DIM_W-1:0] frame_y_q;

  logic [LEVELS-1:0][COL_W-1:0] core_cols_q;
  logic [LEVELS-1:0][ROW_W-1:0] core_rows_q;

  // Measure the frame beyond the core origin
  // At level l the last in-frame padded column is ceil(W/2^l) - 1 - (core_x >> l) + halo, and the
  // in-frame core columns are ceil(W/2^l) - (core_x >> l) before clipping to the core width.
  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      logic [EXT_W-1:0] level_width;
      logic [EXT_W-1:0] level_height;
      logic [EXT_W-1:0] level_x;
      logic [EXT_W-1:0] level_y;
      level_width = (EXT_W'(width) + EXT_W'((1 << level) - 1)) >> level;
      level_height = (EXT_W'(height) + EXT_W'((1 << level) - 1)) >> level;
      level_x = EXT_W'(core_x) >> level;
      level_y = EXT_W'(core_y) >> level;
      core_cols_reach_q[level] <= level_width - level_x;
      core_rows_reach_q[level] <= level_height - level_y;
      col_reach_q[level] <= level_width - level_x + EXT_W'((HALO >> level) - 1);
      row_reach_q[level] <= level_height - level_y + EXT_W'((HALO >> level) - 1);
    end
    first_col_q <= first_col;
    first_row_q <= first_row;
    frame_x_q   <= first_col ? '0 : core_x - DIM_W'(HALO);
    frame_y_q   <= first_row ? '0 : core_y - DIM_W'(HALO);
  end

  // Clip to the padded tile and the core
  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      logic [EXT_W-1:0] tile_last_col;
      logic [EXT_W-1:0] tile_last_row;
      logic [EXT_W-1:0] core_width;
      logic [EXT_W-1:0] core_height;
      tile_last_col = EXT_W'((TILE_W >> level) - 1);
      tile_last_row = EXT_W'((TILE_H >> level) - 1);
      core_width = EXT_W'(CORE_W >> level);
      core_height = EXT_W'(CORE_H >> level);
      col_first[level] <= first_col_q ? COL_W'(HALO >> level) : '0;
      row_first[level] <= first_row_q ? ROW_W'(HALO >> level) : '0;
      col_last[level] <= COL_W'((col_reach_q[level] < tile_last_col) ?
                                col_reach_q[level] : tile_last_col);
      row_last[level] <= ROW_W'((row_reach_q[level] < tile_last_row) ?
                                row_reach_q[level] : tile_last_row);
      core_cols_q[level] <= COL_W'((core_cols_reach_q[level] < core_width) ?
                                   core_cols_reach_q[level] : core_width);
      core_rows_q[level] <= ROW_W'((core_rows_reach_q[level] < core_height) ?
                                   core_rows_reach_q[level] : core_height);
    end
    frame_x <= frame_x_q;
    frame_y <= frame_y_q;
  end

  // Count core pixels and size the L0 window
  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      core_count[level] <= COUNT_W'(core_cols_q[level]) * COUNT_W'(core_rows_q[level]);
    end
    columns <= (COL_W + 1)'(col_last[0]) - (COL_W + 1)'(col_first[0]) + (COL_W + 1)'(1);
    rows <= (ROW_W + 1)'(row_last[0]) - (ROW_W + 1)'(row_first[0]) + (ROW_W + 1)'(1);
    rows_below <= (ROW_W + 1)'(TILE_H - 1) - (ROW_W + 1)'(row_last[0]);
  end

endmodule
