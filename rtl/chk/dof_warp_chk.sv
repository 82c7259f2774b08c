// Warp checker

module dof_warp_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,
    input logic warp_idle,

    input logic             pass_start,
    input pass_kind_e       pass_kind,
    input logic       [1:0] pass_level,
    input logic             pass_warp,

    input logic        words_valid,
    input logic        words_ready,
    input frame_word_t words_data,
    input logic        prop_valid,
    input logic        prop_ready,
    input flow_beat_t  prop_data,
    input logic        frame_valid,
    input logic        frame_ready,
    input frame_beat_t frame_data,

    // Tap checks of each lane and frame, t-1 in bit 2*lane and t+1 in bit 2*lane+1
    input logic [2*LANES-1:0] sample_active,
    input logic [2*LANES-1:0] sample_beyond_reach,
    input logic [2*LANES-1:0] sample_beyond_tile,
    input logic [2*LANES-1:0] sample_beyond_frame
);

  logic frame_take;
  logic prop_take;
  logic in_pass_q;
  logic warp_q;
  int pass_beats_q;
  logic [COL_W-1:0] last_col_q;
  logic [ROW_W-1:0] last_row_q;
  int beats_q;
  int props_q;
  logic [ROW_W-1:0] row_q;
  logic [COL_W-1:0] col_q;

  assign frame_take = frame_valid && frame_ready;
  assign prop_take  = prop_valid && prop_ready;

  // Follow the pass
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      in_pass_q <= 1'b0;
      warp_q <= 1'b0;
      pass_beats_q <= 0;
      last_col_q <= '0;
      last_row_q <= '0;
    end else if (pass_start) begin
      in_pass_q <= pass_kind != PASS_STORED;
      warp_q <= pass_warp && pass_kind == PASS_FUSED;
      pass_beats_q <= (TILE_PIXELS >> (2 * pass_level)) / LANES;
      last_col_q <= COL_W'((TILE_W >> pass_level) - LANES);
      last_row_q <= ROW_W'((TILE_H >> pass_level) - 1);
    end else if (frame_take && frame_data.eop) begin
      in_pass_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || pass_start) begin
      beats_q <= 0;
      props_q <= 0;
      row_q   <= '0;
      col_q   <= '0;
    end else begin
      if (frame_take) begin
        beats_q <= beats_q + 1;
        col_q   <= frame_data.eol ? '0 : frame_data.col + COL_W'(LANES);
        row_q   <= frame_data.eol ? frame_data.row + ROW_W'(1) : frame_data.row;
      end
      if (prop_take) begin
        props_q <= props_q + 1;
      end
    end
  end

  // Check the handshakes
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   frame_valid && !frame_ready |=> frame_valid && $stable(
      frame_data
  ))
  else $error("dof_warp: frame beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   words_valid && !words_ready |=> words_valid && $stable(
      words_data
  ))
  else $error("dof_warp: frame word changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   prop_valid && !prop_ready |=> prop_valid && $stable(
      prop_data
  ))
  else $error("dof_warp: propagation beat changed before it was taken");

  // Check the pass
  assert property (@(posedge clk) disable iff (!rst_n || abort) pass_start |-> warp_idle)
  else $error("dof_warp: pass started while the warp is busy");

  assert property (@(posedge clk) disable iff (!rst_n || abort) frame_valid |-> in_pass_q)
  else $error("dof_warp: frame beat outside a pass");

  assert property (@(posedge clk) disable iff (!rst_n || abort) prop_take |-> warp_q && in_pass_q)
  else $error("dof_warp: propagation beat taken outside a warp pass");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   prop_take |-> props_q < pass_beats_q)
  else $error("dof_warp: more propagation beats than pixels");

  assert property (@(posedge clk) disable iff (!rst_n || abort) warp_idle |-> !frame_valid)
  else $error("dof_warp: idle with a frame beat waiting");

  // Check the beats
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   frame_take |-> frame_data.row == row_q && frame_data.col == col_q &&
                   frame_data.eol == (frame_data.col == last_col_q) &&
                   frame_data.eop == (frame_data.eol && frame_data.row == last_row_q))
  else
    $error(
        "dof_warp: beat at row %0d column %0d out of raster order or misflagged",
        frame_data.row,
        frame_data.col
    );

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   frame_take && frame_data.eop |-> beats_q == pass_beats_q - 1)
  else $error("dof_warp: pass ended after %0d beats", beats_q + 1);

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   frame_take && !warp_q |->
                   frame_data.bad == frame_data.raw_bad && frame_data.warp_invalid == '0 &&
                   frame_data.up == '0 && frame_data.vp == '0 && frame_data.xp == '0)
  else $error("dof_warp: beat of a pass without warp carries warp results");

  // Check that an invalid sample is zero
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n || abort)
                     frame_take && warp_q |->
                     (!frame_data.bad[lane][0] || frame_data.prev[lane] == '0) &&
                     (!frame_data.bad[lane][2] || frame_data.next[lane] == '0) &&
                     (!frame_data.warp_invalid[lane][0] || frame_data.bad[lane][0]) &&
                     (!frame_data.warp_invalid[lane][1] || frame_data.bad[lane][2]) &&
                     frame_data.bad[lane][1] == frame_data.raw_bad[lane][1])
    else $error("dof_warp: lane %0d sample flags inconsistent", lane);
  end

  // Cover the invalid sample cases
  logic flagged_tap;

  always_comb begin
    flagged_tap = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if ((frame_data.bad[lane][0] && !frame_data.warp_invalid[lane][0]) ||
          (frame_data.bad[lane][2] && !frame_data.warp_invalid[lane][1])) begin
        flagged_tap = 1'b1;
      end
    end
  end

  cov_warp_tap_beyond_reach :
  cover property (@(posedge clk) disable iff (!rst_n) |(sample_active & sample_beyond_reach));

  cov_warp_tap_beyond_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
                  |(sample_active & sample_beyond_tile & ~sample_beyond_reach));

  cov_warp_tap_beyond_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
                  |(sample_active & sample_beyond_frame & ~sample_beyond_tile &
                    ~sample_beyond_reach));

  cov_warp_flagged_tap :
  cover property (@(posedge clk) disable iff (!rst_n || abort) frame_take && warp_q && flagged_tap);

endmodule
