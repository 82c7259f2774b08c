// Frame words to beats without compensation

module dof_warp_plain
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic        word_valid,
    output logic        word_ready,
    input  frame_word_t word_data,

    output logic        beat_valid,
    input  logic        beat_ready,
    output frame_beat_t beat_data,

    output logic busy
);

  localparam int unsigned PAIRS_PER_WORD = FRAME_WORD_PX / LANES;
  localparam int unsigned PAIR_W = $clog2(PAIRS_PER_WORD);
  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(PAIRS_PER_WORD - 1);

  logic word_held_q;
  frame_word_t word_q;
  logic [PAIR_W-1:0] pair_q;
  logic load;
  logic last_pair;
  frame_beat_t beat;

  // Split each word into beats of two pixels
  assign load = word_held_q && (!beat_valid || beat_ready);
  assign last_pair = pair_q == LAST_PAIR;
  assign word_ready = rst_n && (abort || !word_held_q || load && last_pair);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      word_held_q <= 1'b0;
      pair_q <= '0;
    end else begin
      if (word_valid && word_ready) begin
        word_held_q <= 1'b1;
      end else if (load && last_pair) begin
        word_held_q <= 1'b0;
      end
      if (load) begin
        pair_q <= pair_q + PAIR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid && word_ready) begin
      word_q <= word_data;
    end
  end

  // Form the beat
  always_comb begin
    beat = '0;
    beat.row = word_q.row;
    beat.col = word_q.col + COL_W'({pair_q, 1'b0});
    beat.eol = word_q.eol && last_pair;
    beat.eop = word_q.eop && last_pair;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.prev[lane] = word_q.sample[0][LANES*pair_q+lane];
      beat.cur[lane]  = word_q.sample[1][LANES*pair_q+lane];
      beat.next[lane] = word_q.sample[2][LANES*pair_q+lane];
      for (int frame = 0; frame < 3; frame++) begin
        beat.bad[lane][frame] = word_q.bad[frame][LANES*pair_q+lane];
        beat.raw_bad[lane][frame] = word_q.bad[frame][LANES*pair_q+lane];
      end
    end
  end

  // Register the stream
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      beat_valid <= 1'b0;
    end else if (!beat_valid || beat_ready) begin
      beat_valid <= word_held_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      beat_data <= beat;
    end
  end

  assign busy = word_held_q || beat_valid;

endmodule
