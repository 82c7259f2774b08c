// Pyramid checker

module dof_pyr_chk
  import dof_pkg::*;
#(
    localparam int unsigned WEIGHT_W   = 9,
    localparam int unsigned L1_NORM_PX = FRAME_WORD_PX / 2,
    localparam int unsigned L2_NORM_PX = FRAME_WORD_PX / 4
) (
    input logic clk,
    input logic rst_n,

    input logic       start,
    input logic       abort,
    input logic [1:0] levels,
    input logic       pyr_idle,

    input logic                        frame_wr_valid,
    input logic                        frame_wr_ready,
    input logic [1+2+FRAME_ADDR_W-1:0] frame_wr_addr,

    input logic                         coarse_valid,
    input logic                         coarse_ready,
    input logic                         coarse_we,
    input logic [1+2+CFRAME_ADDR_W-1:0] coarse_addr,
    input logic [    CFRAME_WORD_W-1:0] coarse_wdata,

    input logic planes_done,

    // Valid kernel weight of each coarse sample ahead of normalization
    input logic                                l1_norm_valid,
    input logic [L1_NORM_PX-1:0][WEIGHT_W-1:0] l1_weight,
    input logic                                l2_norm_valid,
    input logic [L2_NORM_PX-1:0][WEIGHT_W-1:0] l2_weight
);

  localparam int unsigned FRAMES = 3;
  localparam int unsigned L1_WORDS = L1_PIXELS / FRAME_WORD_PX;
  localparam int unsigned L2_WORDS = L2_PIXELS / FRAME_WORD_PX;
  localparam logic [1:0] SEL_MASK = 2'd3;

  logic tile_open;
  logic tile_bank;
  logic frame_word;
  logic coarse_take;
  logic coarse_bank;
  logic [1:0] coarse_sel;
  logic [CFRAME_ADDR_W-1:0] coarse_word;
  int unsigned level_words;
  int unsigned written;
  logic [FRAMES-1:0][CFRAME_WORDS-1:0] seen;

  assign frame_word = frame_wr_valid && frame_wr_ready &&
      frame_wr_addr[FRAME_ADDR_W+:2] != SEL_MASK && levels != 2'd1;
  assign coarse_take = coarse_valid && coarse_ready;
  assign {coarse_bank, coarse_sel, coarse_word} = coarse_addr;
  assign level_words = (levels == 2'd3) ? L1_WORDS + L2_WORDS : L1_WORDS;

  // Follow the loading tile
  // A tile opens with its first frame word and closes with planes_done.
  always_ff @(posedge clk) begin
    if (!rst_n || start || abort) begin
      tile_open <= 1'b0;
    end else if (frame_word) begin
      tile_open <= 1'b1;
    end else if (planes_done) begin
      tile_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_word) begin
      tile_bank <= frame_wr_addr[FRAME_ADDR_W+2];
    end
  end

  // Record the tile's words
  always_ff @(posedge clk) begin
    if (!rst_n || start || abort || planes_done) begin
      written <= 0;
      seen <= '0;
    end else if (coarse_take && coarse_sel != SEL_MASK && 32'(coarse_word) < CFRAME_WORDS) begin
      written <= written + 1;
      seen[coarse_sel][coarse_word] <= 1'b1;
    end
  end

  // Check reset
  assert property (@(posedge clk) !rst_n |=> !coarse_valid && !planes_done)
  else $error("dof_pyr: handshake not cleared by reset");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {coarse_valid, planes_done, pyr_idle}
  ))
  else $error("dof_pyr: control output unknown");

  // Check the coarse write handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   coarse_valid && !coarse_ready && !abort |=> coarse_valid && $stable(
      coarse_addr
  ) && $stable(
      coarse_wdata
  ))
  else $error("dof_pyr: coarse write changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> coarse_we)
  else $error("dof_pyr: read request on the coarse write port");

  assert property (@(posedge clk) disable iff (!rst_n)
                   coarse_valid |-> levels != 2'd1 && coarse_sel != SEL_MASK &&
                   32'(coarse_word) < level_words)
  else $error("dof_pyr: coarse write to frame %0d word %0d", coarse_sel, coarse_word);

  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> tile_open)
  else $error("dof_pyr: coarse write outside a tile");

  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> coarse_bank == tile_bank)
  else $error("dof_pyr: coarse write to bank %0d while bank %0d loads", coarse_bank, tile_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
                   coarse_take && coarse_sel != SEL_MASK && 32'(coarse_word) < CFRAME_WORDS |->
                   !seen[coarse_sel][coarse_word])
  else $error("dof_pyr: coarse word %0d of frame %0d written twice", coarse_word, coarse_sel);

  // Check planes_done
  assert property (@(posedge clk) disable iff (!rst_n) planes_done |-> tile_open && !coarse_valid)
  else $error("dof_pyr: planes_done outside a tile or with a write pending");

  assert property (@(posedge clk) disable iff (!rst_n)
                   planes_done |-> written == FRAMES * level_words)
  else $error("dof_pyr: planes_done after %0d of %0d words", written, FRAMES * level_words);

  // Check idle
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pyr_idle)
  else $error("dof_pyr: busy at job start");

  assert property (@(posedge clk) disable iff (!rst_n) pyr_idle |-> !coarse_valid && !planes_done)
  else $error("dof_pyr: idle with work in flight");

  // Cover the coarse sample cases
  // A sample is flagged below half the kernel weight and filled from its valid taps above it.
  localparam logic [WEIGHT_W-1:0] HALF_WEIGHT = WEIGHT_W'(128);
  localparam logic [WEIGHT_W-1:0] FULL_WEIGHT = WEIGHT_W'(256);

  logic l1_flagged;
  logic l1_filled;
  logic l2_flagged;
  logic l2_filled;

  always_comb begin
    l1_flagged = 1'b0;
    l1_filled  = 1'b0;
    for (int pixel = 0; pixel < int'(L1_NORM_PX); pixel++) begin
      if (l1_weight[pixel] < HALF_WEIGHT) begin
        l1_flagged = 1'b1;
      end else if (l1_weight[pixel] < FULL_WEIGHT) begin
        l1_filled = 1'b1;
      end
    end
    l2_flagged = 1'b0;
    l2_filled  = 1'b0;
    for (int pixel = 0; pixel < int'(L2_NORM_PX); pixel++) begin
      if (l2_weight[pixel] < HALF_WEIGHT) begin
        l2_flagged = 1'b1;
      end else if (l2_weight[pixel] < FULL_WEIGHT) begin
        l2_filled = 1'b1;
      end
    end
  end

  cov_pyr_l1_flagged :
  cover property (@(posedge clk) disable iff (!rst_n) l1_norm_valid && l1_flagged);

  cov_pyr_l1_filled :
  cover property (@(posedge clk) disable iff (!rst_n) l1_norm_valid && l1_filled);

  cov_pyr_l2_flagged :
  cover property (@(posedge clk) disable iff (!rst_n) l2_norm_valid && l2_flagged);

  cov_pyr_l2_filled :
  cover property (@(posedge clk) disable iff (!rst_n) l2_norm_valid && l2_filled);

endmodule
