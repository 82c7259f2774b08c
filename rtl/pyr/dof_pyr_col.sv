// Pyramid vertical filter

module dof_pyr_col
  import dof_pkg::*;
#(
    parameter int unsigned OUT_PX = 4,
    parameter int unsigned GROUPS = 32,
    parameter int unsigned IN_ROWS = 192,
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned HSUM_W = SAMPLE_W + 4,
    localparam int unsigned HWEIGHT_W = 5,
    localparam int unsigned VSUM_W = SAMPLE_W + 8,
    localparam int unsigned WEIGHT_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                              in_valid,
    input logic [        1:0]                in_frame,
    input logic [  ROW_W-1:0]                in_row,
    input logic [GROUP_W-1:0]                in_group,
    input logic [ OUT_PX-1:0][   HSUM_W-1:0] in_sum,
    input logic [ OUT_PX-1:0][   HSUM_W-1:0] in_sum_ok,
    input logic [ OUT_PX-1:0][HWEIGHT_W-1:0] in_weight_ok,

    output logic                             out_valid,
    output logic [        1:0]               out_frame,
    output logic [  ROW_W-1:0]               out_row,
    output logic [GROUP_W-1:0]               out_group,
    output logic [ OUT_PX-1:0][  VSUM_W-1:0] out_sum,
    output logic [ OUT_PX-1:0][  VSUM_W-1:0] out_sum_ok,
    output logic [ OUT_PX-1:0][WEIGHT_W-1:0] out_weight_ok,

    output logic busy
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(IN_ROWS - 1);

  // Partial sums of one output column
  typedef struct packed {
    logic [VSUM_W-1:0]   sum;
    logic [VSUM_W-1:0]   sum_ok;
    logic [WEIGHT_W-1:0] weight_ok;
  } partial_t;

  // The two open outputs of a column: the next one to complete and the one after it
  typedef struct packed {
    partial_t next;
    partial_t after;
  } column_t;

  typedef enum logic [1:0] {
    R_FIRST,
    R_ODD,
    R_EVEN,
    R_LAST
  } row_kind_e;

  localparam int unsigned WORD_W = OUT_PX * $bits(column_t);

  logic [OUT_PX-1:0][$bits(column_t)-1:0] read_word;
  column_t [OUT_PX-1:0] read_columns;
  row_kind_e kind;

  logic stage1_valid_q;
  row_kind_e stage1_kind_q;
  logic [1:0] stage1_frame_q;
  logic [ROW_W-1:0] stage1_row_q;
  logic [GROUP_W-1:0] stage1_group_q;
  partial_t [OUT_PX-1:0] stage1_tap_q;

  logic stage2_valid_q;
  row_kind_e stage2_kind_q;
  logic [1:0] stage2_frame_q;
  logic [ROW_W-1:0] stage2_row_q;
  logic [GROUP_W-1:0] stage2_group_q;
  column_t [OUT_PX-1:0] stage2_old_q;
  partial_t [OUT_PX-1:0] stage2_times1_q;
  partial_t [OUT_PX-1:0] stage2_times4_q;
  partial_t [OUT_PX-1:0] stage2_times5_q;
  partial_t [OUT_PX-1:0] stage2_times6_q;

  logic write_q;
  logic [GROUP_W-1:0] write_group_q;
  column_t [OUT_PX-1:0] write_columns_q;

  function automatic partial_t add(input partial_t a, input partial_t b);
    return
    '{sum: a.sum + b.sum, sum_ok: a.sum_ok + b.sum_ok, weight_ok: a.weight_ok + b.weight_ok}
    ;
  endfunction

  function automatic partial_t shift(input partial_t a, input int unsigned amount);
    return '{sum: a.sum << amount, sum_ok: a.sum_ok << amount, weight_ok: a.weight_ok << amount};
  endfunction

  // Classify the input row
  always_comb begin
    if (in_row == '0) begin
      kind = R_FIRST;
    end else if (in_row == LAST_ROW) begin
      kind = R_LAST;
    end else if (in_row[0]) begin
      kind = R_ODD;
    end else begin
      kind = R_EVEN;
    end
  end

  // Read the column's open outputs
  dof_rf_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .we   (write_q),
      .waddr(write_group_q),
      .wdata(write_columns_q),
      .re   (in_valid),
      .raddr(in_group),
      .rdata(read_word)
  );

  assign read_columns = read_word;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      write_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid;
      stage2_valid_q <= stage1_valid_q;
      write_q <= stage2_valid_q && stage2_kind_q != R_LAST;
      out_valid <= stage2_valid_q && (stage2_kind_q == R_EVEN || stage2_kind_q == R_LAST);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage1_kind_q  <= kind;
      stage1_frame_q <= in_frame;
      stage1_row_q   <= in_row;
      stage1_group_q <= in_group;
      for (int pixel = 0; pixel < OUT_PX; pixel++) begin
        stage1_tap_q[pixel] <= '{
            sum: VSUM_W'(in_sum[pixel]),
            sum_ok: VSUM_W'(in_sum_ok[pixel]),
            weight_ok: WEIGHT_W'(in_weight_ok[pixel])
        };
      end
    end
  end

  // Form the tap multiples
  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_kind_q  <= stage1_kind_q;
      stage2_frame_q <= stage1_frame_q;
      stage2_row_q   <= stage1_row_q;
      stage2_group_q <= stage1_group_q;
      stage2_old_q   <= read_columns;
      for (int pixel = 0; pixel < OUT_PX; pixel++) begin
        stage2_times1_q[pixel] <= stage1_tap_q[pixel];
        stage2_times4_q[pixel] <= shift(stage1_tap_q[pixel], 2);
        stage2_times5_q[pixel] <= add(stage1_tap_q[pixel], shift(stage1_tap_q[pixel], 2));
        stage2_times6_q[pixel] <= add(shift(stage1_tap_q[pixel], 1), shift(stage1_tap_q[pixel], 2));
      end
    end
  end

  // Complete one output and open the next
  // Row 0 stands for rows -2, -1 and 0 of the clamped kernel (weight 11), and the last row for
  // itself and the row below (weight 5).
  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      write_group_q <= stage2_group_q;
      for (int pixel = 0; pixel < OUT_PX; pixel++) begin
        unique case (stage2_kind_q)
          R_FIRST: begin
            write_columns_q[pixel].next  <= add(stage2_times5_q[pixel], stage2_times6_q[pixel]);
            write_columns_q[pixel].after <= stage2_times1_q[pixel];
          end
          R_ODD: begin
            write_columns_q[pixel].next  <= add(stage2_old_q[pixel].next, stage2_times4_q[pixel]);
            write_columns_q[pixel].after <= add(stage2_old_q[pixel].after, stage2_times4_q[pixel]);
          end
          default: begin
            write_columns_q[pixel].next  <= add(stage2_old_q[pixel].after, stage2_times6_q[pixel]);
            write_columns_q[pixel].after <= stage2_times1_q[pixel];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      out_frame <= stage2_frame_q;
      out_row   <= (stage2_kind_q == R_LAST) ? LAST_ROW >> 1 : (stage2_row_q >> 1) - ROW_W'(1);
      out_group <= stage2_group_q;
      for (int pixel = 0; pixel < OUT_PX; pixel++) begin
        partial_t total;
        total = add(
          stage2_old_q[pixel].next,
          (stage2_kind_q == R_LAST) ? stage2_times5_q[pixel] : stage2_times1_q[pixel]
        );
        out_sum[pixel] <= total.sum;
        out_sum_ok[pixel] <= total.sum_ok;
        out_weight_ok[pixel] <= total.weight_ok;
      end
    end
  end

  assign busy = stage1_valid_q || stage2_valid_q || write_q || out_valid;

endmodule
