// Frame and mask writer of the loading bank

module dof_tile_frame_wr
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic abort,
    input logic depth12,
    input logic mask_en,

    input logic             tile_begin,
    input logic             tile_bank,
    input logic             tile_left_pad,
    input logic [COL_W-1:0] tile_col_last,

    input  logic                     beat_valid,
    output logic                     beat_ready,
    input  stream_e                  beat_stream,
    input  logic    [AXI_DATA_W-1:0] beat_data,
    input  logic    [           4:0] beat_nbytes,
    input  logic                     beat_row_last,

    dof_mem_port_if.client frame_wr,

    output logic done,
    output logic busy
);

  localparam int unsigned WORD_COLS = TILE_W / FRAME_WORD_PX;
  localparam int unsigned WORD_COL_W = $clog2(WORD_COLS);
  localparam int unsigned MASK_COLS = TILE_W / MASK_WORD_PX;
  localparam int unsigned MASK_COL_W = $clog2(MASK_COLS);
  localparam int unsigned BEAT_PX = AXI_BEAT_BYTES;
  localparam int unsigned PAD_WORDS = HALO / FRAME_WORD_PX;
  localparam int unsigned ROWS_W = $clog2(4 * TILE_H + 1);
  localparam logic [WORD_COL_W-1:0] LAST_WORD_COL = WORD_COL_W'(WORD_COLS - 1);
  localparam logic [MASK_COL_W-1:0] LAST_MASK_COL = MASK_COL_W'(MASK_COLS - 1);
  localparam logic [MASK_ADDR_W-1:0] LAST_MASK_WORD = MASK_ADDR_W'(MASK_WORDS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_H - 1);
  localparam logic [1:0] SEL_MASK = 2'd3;

  typedef enum logic [1:0] {
    P_DATA,
    P_TRAIL,
    P_MASK_EMIT
  } phase_e;

  phase_e phase_q;
  logic [ROW_W-1:0] row_q;
  logic [WORD_COL_W-1:0] word_col_q;
  logic half_q;
  logic [MASK_COL_W-1:0] mask_col_q;
  logic mask_beat_q;
  logic [TILE_W-1:0] mask_bits_q;
  logic [ROWS_W-1:0] rows_done_q;
  logic fill_q;
  logic [MASK_ADDR_W-1:0] fill_word_q;

  logic write_free;
  logic is_mask;
  logic [BEAT_PX-1:0][SAMPLE_W-1:0] pixels;
  logic [4:0] beat_pixels;
  logic [SAMPLE_W-1:0] first_pixel;
  logic [SAMPLE_W-1:0] last_pixel;
  logic lead;
  logic more_data;
  logic [FRAME_WORD_PX-1:0][SAMPLE_W-1:0] data_word;
  logic [MASK_WORD_PX-1:0] mask_word;
  logic [TILE_W-1:0] mask_bits_next;
  logic first_bit;
  logic last_bit;

  logic frame_write;
  logic mask_latch;
  logic mask_write;
  logic fill_write;
  logic row_end;
  logic [ROWS_W-1:0] rows_expected;

  assign write_free = !frame_wr.req_valid || frame_wr.req_ready;
  assign is_mask = beat_stream == STREAM_MASK;

  // Unpack the beat's pixels
  // 8-bit samples move to the top of the 12-bit sample, 12-bit containers lose their upper bits.
  always_comb begin
    for (int index = 0; index < BEAT_PX; index++) begin
      if (depth12) begin
        pixels[index] = (index < BEAT_PX / 2) ? beat_data[16*index+:SAMPLE_W] : '0;
      end else begin
        pixels[index] = {beat_data[8*index+:8], 4'h0};
      end
    end
    beat_pixels = depth12 ? beat_nbytes >> 1 : beat_nbytes;
    first_pixel = pixels[0];
    last_pixel  = pixels[4'(beat_pixels-5'd1)];
  end

  // Compose the next frame word
  // Lanes past the row's last pixel repeat that pixel, which is the right-edge replication.
  assign lead = tile_left_pad && 32'(word_col_q) < PAD_WORDS;
  assign more_data = !depth12 && !half_q && beat_pixels > 5'(FRAME_WORD_PX);

  always_comb begin
    for (int lane = 0; lane < FRAME_WORD_PX; lane++) begin
      logic [4:0] index;
      index = 5'(lane) + ((!depth12 && half_q) ? 5'(FRAME_WORD_PX) : 5'd0);
      if (phase_q == P_TRAIL) begin
        data_word[lane] = last_pixel;
      end else if (lead) begin
        data_word[lane] = first_pixel;
      end else begin
        data_word[lane] = (index < beat_pixels) ? pixels[index[3:0]] : last_pixel;
      end
    end
  end

  // Place a mask beat in the row
  always_comb begin
    logic [8:0] offset;
    offset = (tile_left_pad ? 9'(HALO) : 9'd0) + (mask_beat_q ? 9'(AXI_DATA_W) : 9'd0);
    mask_bits_next = mask_bits_q;
    for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      if (32'(offset) + bit_index < TILE_W) begin
        mask_bits_next[8'(32'(offset)+bit_index)] = beat_data[bit_index];
      end
    end
  end

  // Compose the next mask word with edge replication
  assign first_bit = mask_bits_q[tile_left_pad?COL_W'(HALO) : COL_W'(0)];
  assign last_bit  = mask_bits_q[tile_col_last];

  always_comb begin
    for (int bit_index = 0; bit_index < MASK_WORD_PX; bit_index++) begin
      logic [COL_W-1:0] column;
      column = {mask_col_q, 5'(bit_index)};
      if (tile_left_pad && column < COL_W'(HALO)) begin
        mask_word[bit_index] = first_bit;
      end else if (column > tile_col_last) begin
        mask_word[bit_index] = last_bit;
      end else begin
        mask_word[bit_index] = mask_bits_q[column];
      end
    end
  end

  // Decide the cycle's action
  assign frame_write = !abort && beat_valid && !is_mask && write_free;
  assign mask_latch  = !abort && beat_valid && is_mask && phase_q == P_DATA;
  assign mask_write  = !abort && beat_valid && is_mask && phase_q == P_MASK_EMIT && write_free;
  assign fill_write  = !abort && fill_q && write_free && !frame_write && !mask_write;

  always_comb begin
    beat_ready = 1'b0;
    row_end = 1'b0;
    if (frame_write) begin
      if (phase_q == P_TRAIL) begin
        row_end = word_col_q == LAST_WORD_COL;
      end else if (!lead && !more_data) begin
        row_end = beat_row_last && word_col_q == LAST_WORD_COL;
        beat_ready = !beat_row_last;
      end
      beat_ready = beat_ready || row_end;
    end else if (mask_latch) begin
      beat_ready = !beat_row_last;
    end else if (mask_write) begin
      row_end = mask_col_q == LAST_MASK_COL;
      beat_ready = row_end;
    end
  end

  // Advance through the row
  always_ff @(posedge clk) begin
    if (!rst_n || abort || tile_begin) begin
      phase_q <= P_DATA;
      row_q <= '0;
      word_col_q <= '0;
      half_q <= 1'b0;
      mask_col_q <= '0;
      mask_beat_q <= 1'b0;
      rows_done_q <= '0;
    end else begin
      if (frame_write) begin
        word_col_q <= word_col_q + WORD_COL_W'(1);
        if (phase_q == P_DATA && !lead) begin
          half_q <= more_data;
          if (beat_row_last && !more_data && !row_end) begin
            phase_q <= P_TRAIL;
          end
        end
      end
      if (mask_latch) begin
        if (beat_row_last) begin
          phase_q <= P_MASK_EMIT;
        end else begin
          mask_beat_q <= 1'b1;
        end
      end
      if (mask_write) begin
        mask_col_q <= mask_col_q + MASK_COL_W'(1);
      end
      if (row_end) begin
        phase_q <= P_DATA;
        row_q <= (row_q == LAST_ROW) ? '0 : row_q + ROW_W'(1);
        word_col_q <= '0;
        half_q <= 1'b0;
        mask_col_q <= '0;
        mask_beat_q <= 1'b0;
        rows_done_q <= rows_done_q + ROWS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mask_latch) begin
      mask_bits_q <= mask_bits_next;
    end
  end

  // Fill the mask array when the job has no mask
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      fill_q <= 1'b0;
      fill_word_q <= '0;
    end else if (tile_begin) begin
      fill_q <= !mask_en;
      fill_word_q <= '0;
    end else if (fill_write) begin
      fill_word_q <= fill_word_q + MASK_ADDR_W'(1);
      if (fill_word_q == LAST_MASK_WORD) begin
        fill_q <= 1'b0;
      end
    end
  end

  // Register the write
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      frame_wr.req_valid <= 1'b0;
    end else if (write_free) begin
      frame_wr.req_valid <= frame_write || mask_write || fill_write;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_write) begin
      frame_wr.req_addr  <= {tile_bank, beat_stream[1:0], row_q, word_col_q};
      frame_wr.req_wdata <= data_word;
    end else if (mask_write) begin
      frame_wr.req_addr <= {
        tile_bank, SEL_MASK, (FRAME_ADDR_W - MASK_ADDR_W)'(0), row_q, mask_col_q
      };
      frame_wr.req_wdata <= FRAME_WORD_W'(mask_word);
    end else if (fill_write) begin
      frame_wr.req_addr  <= {tile_bank, SEL_MASK, (FRAME_ADDR_W - MASK_ADDR_W)'(0), fill_word_q};
      frame_wr.req_wdata <= FRAME_WORD_W'({MASK_WORD_PX{1'b1}});
    end
  end

  assign frame_wr.req_we = 1'b1;

  // Report the tile complete
  assign rows_expected = ROWS_W'(mask_en ? 4 * TILE_H : 3 * TILE_H);
  assign done = rows_done_q == rows_expected && !fill_q && !frame_wr.req_valid;
  assign busy = frame_wr.req_valid;

endmodule
