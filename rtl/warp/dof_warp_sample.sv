// Compensated sample of one lane and one frame

module dof_warp_sample
  import dof_pkg::*;
#(
    // t-1 is taken against the flow, t+1 along it
    parameter bit NEGATE = 1'b0,
    localparam int unsigned REACH_W = $clog2(WARP_REACH + 1),
    localparam int unsigned SLOT_W = 6,
    localparam int unsigned WINDOW_ADDR_W = 10,
    localparam int unsigned ENTRY_PX = FRAME_WORD_PX / 2,
    localparam int unsigned TAP_W = SAMPLE_W + 1,
    localparam int unsigned ENTRY_W = ENTRY_PX * TAP_W
) (
    input logic clk,
    input logic rst_n,

    // Pass geometry, stable through the pass
    input logic [REACH_W-1:0] reach,
    input logic [  ROW_W-1:0] last_row,
    input logic [  COL_W-1:0] last_col,
    input logic [  ROW_W-1:0] row_first,
    input logic [  ROW_W-1:0] row_last,
    input logic [  COL_W-1:0] col_first,
    input logic [  COL_W-1:0] col_last,

    // Pixel and its flow
    input logic        [ ROW_W-1:0] row,
    input logic        [ COL_W-1:0] col,
    input logic        [SLOT_W-1:0] row_slot,
    input logic signed [FLOW_W-1:0] flow_u,
    input logic signed [FLOW_W-1:0] flow_v,
    input logic                     read_en,

    // Window writes
    input logic                                  write_en,
    input logic                                  write_parity,
    input logic [WINDOW_ADDR_W-1:0]              write_addr,
    input logic [              1:0][ENTRY_W-1:0] write_entry,

    // Result eight cycles after the pixel
    output logic [SAMPLE_W-1:0] value,
    output logic                invalid,
    output logic                outside
);

  localparam int unsigned WINDOW_SLOTS = 2 * WARP_REACH + 2;
  localparam int unsigned WINDOW_DEPTH = (WINDOW_SLOTS / 2) * (TILE_W / FRAME_WORD_PX);
  localparam int unsigned POS_W = 10;
  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned WEIGHT_W = FRACTION_W + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + WEIGHT_W;
  localparam int unsigned ROW_SUM_W = PRODUCT_W;
  localparam int unsigned TOTAL_W = ROW_SUM_W + WEIGHT_W;
  localparam logic signed [SHIFT_W-1:0] CLAMP_REACH = SHIFT_W'(WARP_REACH);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(WINDOW_SLOTS - 1);
  localparam logic [WEIGHT_W-1:0] FULL_WEIGHT = WEIGHT_W'(1 << FRACTION_W);
  localparam logic [TOTAL_W-1:0] HALF = TOTAL_W'(1 << (2 * FRACTION_W - 1));

  // Split the displacement into whole and fractional parts
  logic signed [FLOW_W:0] shift_v;
  logic signed [FLOW_W:0] shift_u;
  logic signed [SHIFT_W-1:0] offset_y_q;
  logic signed [SHIFT_W-1:0] offset_x_q;
  logic signed [POS_W-1:0] y0_q;
  logic signed [POS_W-1:0] x0_q;
  logic [FRACTION_W-1:0] fy_a_q;
  logic [FRACTION_W-1:0] fx_a_q;
  logic [SLOT_W-1:0] row_slot_a_q;
  logic read_a_q;

  assign shift_v = NEGATE ? -(FLOW_W + 1)'(flow_v) : (FLOW_W + 1)'(flow_v);
  assign shift_u = NEGATE ? -(FLOW_W + 1)'(flow_u) : (FLOW_W + 1)'(flow_u);

  always_ff @(posedge clk) begin
    offset_y_q <= SHIFT_W'(shift_v >>> FRACTION_W);
    offset_x_q <= SHIFT_W'(shift_u >>> FRACTION_W);
    y0_q <= $signed({2'b00, row}) + POS_W'(shift_v >>> FRACTION_W);
    x0_q <= $signed({2'b00, col}) + POS_W'(shift_u >>> FRACTION_W);
    fy_a_q <= shift_v[FRACTION_W-1:0];
    fx_a_q <= shift_u[FRACTION_W-1:0];
    row_slot_a_q <= row_slot;
  end

  // Check the used taps
  logic fy_used;
  logic fx_used;
  logic signed [SHIFT_W-1:0] reach_signed;
  logic signed [POS_W-1:0] last_row_signed;
  logic signed [POS_W-1:0] last_col_signed;
  logic signed [POS_W-1:0] row_first_signed;
  logic signed [POS_W-1:0] row_last_signed;
  logic signed [POS_W-1:0] col_first_signed;
  logic signed [POS_W-1:0] col_last_signed;
  logic beyond_reach;
  logic beyond_tile;
  logic beyond_frame;

  assign fy_used = fy_a_q != '0;
  assign fx_used = fx_a_q != '0;
  assign reach_signed = $signed(SHIFT_W'(reach));
  assign last_row_signed = $signed({2'b00, last_row});
  assign last_col_signed = $signed({2'b00, last_col});
  assign row_first_signed = $signed({2'b00, row_first});
  assign row_last_signed = $signed({2'b00, row_last});
  assign col_first_signed = $signed({2'b00, col_first});
  assign col_last_signed = $signed({2'b00, col_last});

  assign beyond_reach = offset_y_q < -reach_signed || offset_y_q > reach_signed ||
      (fy_used && offset_y_q >= reach_signed) || offset_x_q < -reach_signed ||
      offset_x_q > reach_signed || (fx_used && offset_x_q >= reach_signed);
  assign beyond_tile = y0_q < 0 || y0_q > last_row_signed || (fy_used && y0_q >= last_row_signed) ||
      x0_q < 0 || x0_q > last_col_signed || (fx_used && x0_q >= last_col_signed);
  assign beyond_frame = y0_q < row_first_signed || y0_q > row_last_signed ||
      (fy_used && y0_q >= row_last_signed) || x0_q < col_first_signed ||
      x0_q > col_last_signed || (fx_used && x0_q >= col_last_signed);

  // Address the four banks
  // Clamp a tap beyond the reach or the tile to a legal address. Its sample is invalid anyway.
  logic signed [SLOT_W+1:0] offset_y_clamped;
  logic signed [SLOT_W+1:0] slot_sum;
  logic [SLOT_W-1:0] slot0;
  logic [SLOT_W-1:0] slot1;
  logic [COL_W-1:0] x0_clamped;
  logic [COL_W-1:0] x1_clamped;
  logic [1:0][1:0] pixel_select;
  logic [1:0][1:0][WINDOW_ADDR_W-1:0] read_addr;
  logic [1:0][1:0][WINDOW_ADDR_W-1:0] read_addr_b_q;
  logic [1:0][1:0] pixel_b_q;
  logic y0_odd_b_q;
  logic x0_odd_b_q;
  logic [FRACTION_W-1:0] fy_b_q;
  logic [FRACTION_W-1:0] fx_b_q;
  logic outside_b_q;
  logic read_b_q;

  always_comb begin
    if (offset_y_q < -CLAMP_REACH) begin
      offset_y_clamped = -(SLOT_W + 2)'(WARP_REACH);
    end else if (offset_y_q > CLAMP_REACH) begin
      offset_y_clamped = (SLOT_W + 2)'(WARP_REACH);
    end else begin
      offset_y_clamped = (SLOT_W + 2)'(offset_y_q);
    end

    slot_sum = $signed({2'b00, row_slot_a_q}) + offset_y_clamped;
    if (slot_sum < 0) begin
      slot0 = SLOT_W'(slot_sum + (SLOT_W + 2)'(WINDOW_SLOTS));
    end else if (slot_sum > $signed({2'b00, LAST_SLOT})) begin
      slot0 = SLOT_W'(slot_sum - (SLOT_W + 2)'(WINDOW_SLOTS));
    end else begin
      slot0 = SLOT_W'(slot_sum);
    end
    slot1 = (slot0 == LAST_SLOT) ? '0 : slot0 + SLOT_W'(1);

    if (x0_q < 0) begin
      x0_clamped = '0;
    end else if (x0_q > last_col_signed) begin
      x0_clamped = last_col;
    end else begin
      x0_clamped = COL_W'(x0_q);
    end
    x1_clamped = x0_clamped + COL_W'(1);
  end

  always_comb begin
    for (int column_parity = 0; column_parity < 2; column_parity++) begin
      logic [COL_W-2:0] column;
      column = (x0_clamped[0] == 1'(column_parity)) ? x0_clamped[COL_W-1:1] : x1_clamped[COL_W-1:1];
      pixel_select[column_parity] = column[1:0];
      for (int parity = 0; parity < 2; parity++) begin
        logic [SLOT_W-2:0] slot_index;
        slot_index = (slot0[0] == 1'(parity)) ? slot0[SLOT_W-1:1] : slot1[SLOT_W-1:1];
        read_addr[parity][column_parity] = {slot_index, column[COL_W-2:2]};
      end
    end
  end

  always_ff @(posedge clk) begin
    read_addr_b_q <= read_addr;
    pixel_b_q <= pixel_select;
    y0_odd_b_q <= slot0[0];
    x0_odd_b_q <= x0_clamped[0];
    fy_b_q <= fy_a_q;
    fx_b_q <= fx_a_q;
    outside_b_q <= beyond_reach || beyond_tile || beyond_frame;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_a_q <= 1'b0;
      read_b_q <= 1'b0;
    end else begin
      read_a_q <= read_en;
      read_b_q <= read_a_q;
    end
  end

  // Hold the window
  // Bank (row parity, column parity) keeps four pixels of one parity of each word of a row.
  logic [1:0][1:0][ENTRY_W-1:0] bank_data;

  for (genvar parity = 0; parity < 2; parity++) begin : g_row_bank
    for (genvar column_parity = 0; column_parity < 2; column_parity++) begin : g_column_bank
      dof_rf_1r1w #(
          .DEPTH(WINDOW_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_bank (
          .clk  (clk),
          .we   (write_en && write_parity == 1'(parity)),
          .waddr(write_addr),
          .wdata(write_entry[column_parity]),
          .re   (read_b_q),
          .raddr(read_addr_b_q[parity][column_parity]),
          .rdata(bank_data[parity][column_parity])
      );
    end
  end

  logic [1:0][1:0] pixel_r_q;
  logic y0_odd_r_q;
  logic x0_odd_r_q;
  logic [FRACTION_W-1:0] fy_r_q;
  logic [FRACTION_W-1:0] fx_r_q;
  logic outside_r_q;

  always_ff @(posedge clk) begin
    pixel_r_q <= pixel_b_q;
    y0_odd_r_q <= y0_odd_b_q;
    x0_odd_r_q <= x0_odd_b_q;
    fy_r_q <= fy_b_q;
    fx_r_q <= fx_b_q;
    outside_r_q <= outside_b_q;
  end

  // Gather the taps
  logic [1:0][1:0][TAP_W-1:0] tap;
  logic tap_bad;
  logic [1:0][1:0][SAMPLE_W-1:0] tap_sample_q;
  logic [FRACTION_W-1:0] fy_c_q;
  logic [FRACTION_W-1:0] fx_c_q;
  logic invalid_c_q;
  logic outside_c_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        logic parity;
        logic column_parity;
        logic [1:0] pixel;
        parity = y0_odd_r_q ^ 1'(i);
        column_parity = x0_odd_r_q ^ 1'(j);
        pixel = pixel_r_q[column_parity];
        tap[i][j] = bank_data[parity][column_parity][TAP_W*pixel+:TAP_W];
      end
    end
    tap_bad = tap[0][0][SAMPLE_W] || (fx_r_q != '0 && tap[0][1][SAMPLE_W]) ||
        (fy_r_q != '0 && tap[1][0][SAMPLE_W]) ||
        (fx_r_q != '0 && fy_r_q != '0 && tap[1][1][SAMPLE_W]);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        tap_sample_q[i][j] <= tap[i][j][SAMPLE_W-1:0];
      end
    end
    fy_c_q <= fy_r_q;
    fx_c_q <= fx_r_q;
    invalid_c_q <= outside_r_q || tap_bad;
    outside_c_q <= outside_r_q;
  end

  // Weigh the columns
  logic [1:0][1:0][PRODUCT_W-1:0] product_d_q;
  logic [FRACTION_W-1:0] fy_d_q;
  logic invalid_d_q;
  logic outside_d_q;
  logic [WEIGHT_W-1:0] weight_x0;

  assign weight_x0 = FULL_WEIGHT - WEIGHT_W'(fx_c_q);

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      product_d_q[i][0] <= PRODUCT_W'(tap_sample_q[i][0]) * PRODUCT_W'(weight_x0);
      product_d_q[i][1] <= PRODUCT_W'(tap_sample_q[i][1]) * PRODUCT_W'(fx_c_q);
    end
    fy_d_q <= fy_c_q;
    invalid_d_q <= invalid_c_q;
    outside_d_q <= outside_c_q;
  end

  // Sum each row
  logic [1:0][ROW_SUM_W-1:0] row_sum_e_q;
  logic [FRACTION_W-1:0] fy_e_q;
  logic invalid_e_q;
  logic outside_e_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      row_sum_e_q[i] <= product_d_q[i][0] + product_d_q[i][1];
    end
    fy_e_q <= fy_d_q;
    invalid_e_q <= invalid_d_q;
    outside_e_q <= outside_d_q;
  end

  // Weigh the rows
  logic [1:0][TOTAL_W-1:0] weighted_f_q;
  logic invalid_f_q;
  logic outside_f_q;
  logic [WEIGHT_W-1:0] weight_y0;

  assign weight_y0 = FULL_WEIGHT - WEIGHT_W'(fy_e_q);

  always_ff @(posedge clk) begin
    weighted_f_q[0] <= TOTAL_W'(row_sum_e_q[0]) * TOTAL_W'(weight_y0);
    weighted_f_q[1] <= TOTAL_W'(row_sum_e_q[1]) * TOTAL_W'(fy_e_q);
    invalid_f_q <= invalid_e_q;
    outside_f_q <= outside_e_q;
  end

  // Round and drop invalid samples
  logic [TOTAL_W-1:0] total;

  assign total = weighted_f_q[0] + weighted_f_q[1] + HALF;

  logic unused_total;
  assign unused_total = ^{total[TOTAL_W-1:2*FRACTION_W+SAMPLE_W], total[2*FRACTION_W-1:0], x1_clamped[0], slot1[0]};

  always_ff @(posedge clk) begin
    value   <= invalid_f_q ? '0 : total[2*FRACTION_W+:SAMPLE_W];
    invalid <= invalid_f_q;
    outside <= outside_f_q;
  end

endmodule
