// Per-job statistics

module dof_out_stats
  import dof_pkg::*;
#(
    parameter int unsigned STATS_WORDS = 32,
    parameter int unsigned RESIDUAL_W  = 40
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [TAG_W-1:0] tag,
    input logic [31:0] source_word,
    input logic [3:0] shift,

    input logic                  tile_taken,
    input logic                  tile_read_err,
    input logic                  tile_diverged,
    input logic                  tile_prior_rej,
    input logic                  tile_pass_limit,
    input logic [RESIDUAL_W-1:0] tile_residual,

    input logic                pixels_sent,
    input record_t [LANES-1:0] pixels,
    input logic    [LANES-1:0] pixels_written,
    input logic    [LANES-1:0] pixels_unchecked,

    output logic                         busy,
    output logic [STATS_WORDS-1:0][31:0] words
);

  localparam int unsigned BINS = 16;
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned MAG_W = FLOW_W + 1;
  localparam int unsigned WORD_INVALID = 16;
  localparam int unsigned WORD_RESIDUAL_LOW = 17;
  localparam int unsigned WORD_RESIDUAL_HIGH = 18;
  localparam int unsigned WORD_TAG = 19;
  localparam int unsigned WORD_DIVERGED = 20;
  localparam int unsigned WORD_REJECTED = 21;
  localparam int unsigned WORD_OCCLUDED = 22;
  localparam int unsigned WORD_UNCHECKED = 23;
  localparam int unsigned WORD_PASS_LIMIT = 24;
  localparam int unsigned WORD_SOURCE = 25;
  localparam int unsigned TILE_COUNT_W = 8;

  // Pixel pipeline
  logic                                s1_valid;
  logic [       LANES-1:0]             s1_lane;
  logic [       LANES-1:0]             s1_zero_conf;
  logic [       LANES-1:0][FLOW_W-1:0] s1_abs_u;
  logic [       LANES-1:0][FLOW_W-1:0] s1_abs_v;
  logic                                s2_valid;
  logic [       LANES-1:0]             s2_lane;
  logic [       LANES-1:0][ MAG_W-1:0] s2_magnitude;
  logic                                s3_valid;
  logic [       LANES-1:0]             s3_lane;
  logic [       LANES-1:0][ BIN_W-1:0] s3_bin;
  logic [             1:0]             s1_invalid;
  logic [       LANES-1:0]             s1_occluded;
  logic [       LANES-1:0]             s1_unchecked;

  // Totals
  logic [            31:0]             histogram        [BINS];
  logic [            31:0]             invalid_count;
  logic [            31:0]             occluded_count;
  logic [            31:0]             unchecked_count;
  logic [            31:0]             residual_low;
  logic [            31:0]             residual_high;
  logic [ RESIDUAL_W-33:0]             residual_pending;
  logic                                residual_carry;
  logic                                residual_add;
  logic [            32:0]             residual_low_sum;
  logic [TILE_COUNT_W-1:0]             read_error_tiles;
  logic [     COUNT_W-1:0]             diverged_tiles;
  logic [     COUNT_W-1:0]             rejected_tiles;
  logic [     COUNT_W-1:0]             pass_limit_tiles;

  // Measure each written pixel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= pixels_sent;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_lane <= pixels_written;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s1_zero_conf[lane] <= pixels_written[lane] && pixels[lane].conf == '0;
      s1_occluded[lane] <= pixels_written[lane] && pixels[lane].flags[FLAG_OCCLUDED];
      s1_unchecked[lane] <= pixels_written[lane] && pixels_unchecked[lane];
      s1_abs_u[lane] <= pixels[lane].u[FLOW_W-1] ? -pixels[lane].u : pixels[lane].u;
      s1_abs_v[lane] <= pixels[lane].v[FLOW_W-1] ? -pixels[lane].v : pixels[lane].v;
    end

    s2_lane <= s1_lane;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s2_magnitude[lane] <= {1'b0, s1_abs_u[lane]} + {1'b0, s1_abs_v[lane]};
    end

    s3_lane <= s2_lane;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      s3_bin[lane] <= histogram_bin(s2_magnitude[lane] >> shift);
    end
  end

  assign s1_invalid = 2'(s1_zero_conf[0]) + 2'(s1_zero_conf[1]);

  // Count pixels
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int bin = 0; bin < int'(BINS); bin++) begin
        histogram[bin] <= '0;
      end
      invalid_count   <= '0;
      occluded_count  <= '0;
      unchecked_count <= '0;
    end else begin
      if (s1_valid) begin
        invalid_count   <= invalid_count + 32'(s1_invalid);
        occluded_count  <= occluded_count + 32'(s1_occluded[0]) + 32'(s1_occluded[1]);
        unchecked_count <= unchecked_count + 32'(s1_unchecked[0]) + 32'(s1_unchecked[1]);
      end
      if (s3_valid) begin
        for (int bin = 0; bin < int'(BINS); bin++) begin
          histogram[bin] <= saturating_add(
              histogram[bin],
              2'(s3_lane[0] && s3_bin[0] == BIN_W'(bin)) + 2'(s3_lane[1] && s3_bin[1] == BIN_W'(bin))
          );
        end
      end
    end
  end

  // Count tiles and add their residual sums
  // A tile with a read error has every confidence forced to zero, so its residual is left out.
  assign residual_low_sum = {1'b0, residual_low} + {1'b0, tile_residual[31:0]};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      residual_low <= '0;
      residual_high <= '0;
      residual_pending <= '0;
      residual_carry <= 1'b0;
      residual_add <= 1'b0;
      read_error_tiles <= '0;
      diverged_tiles <= '0;
      rejected_tiles <= '0;
      pass_limit_tiles <= '0;
    end else begin
      residual_add <= 1'b0;
      if (tile_taken) begin
        if (!tile_read_err) begin
          residual_low <= residual_low_sum[31:0];
          residual_carry <= residual_low_sum[32];
          residual_pending <= tile_residual[RESIDUAL_W-1:32];
          residual_add <= 1'b1;
        end
        if (tile_read_err && read_error_tiles != '1) begin
          read_error_tiles <= read_error_tiles + TILE_COUNT_W'(1);
        end
        if (tile_diverged) begin
          diverged_tiles <= diverged_tiles + COUNT_W'(1);
        end
        if (tile_prior_rej) begin
          rejected_tiles <= rejected_tiles + COUNT_W'(1);
        end
        if (tile_pass_limit) begin
          pass_limit_tiles <= pass_limit_tiles + COUNT_W'(1);
        end
      end
      if (residual_add) begin
        residual_high <= residual_high + 32'(residual_pending) + 32'(residual_carry);
      end
    end
  end

  // Lay out the record
  always_comb begin
    words = '0;
    for (int bin = 0; bin < int'(BINS); bin++) begin
      words[bin] = histogram[bin];
    end
    words[WORD_INVALID] = invalid_count;
    words[WORD_RESIDUAL_LOW] = residual_low;
    words[WORD_RESIDUAL_HIGH] = residual_high;
    words[WORD_TAG] = {8'd0, read_error_tiles, tag};
    words[WORD_DIVERGED] = 32'(diverged_tiles);
    words[WORD_REJECTED] = 32'(rejected_tiles);
    words[WORD_OCCLUDED] = occluded_count;
    words[WORD_UNCHECKED] = unchecked_count;
    words[WORD_PASS_LIMIT] = 32'(pass_limit_tiles);
    words[WORD_SOURCE] = source_word;
  end

  assign busy = s1_valid || s2_valid || s3_valid || residual_add;

  function automatic logic [BIN_W-1:0] histogram_bin(input logic [MAG_W-1:0] value);
    return (value > MAG_W'(BINS - 1)) ? BIN_W'(BINS - 1) : value[BIN_W-1:0];
  endfunction

  function automatic logic [31:0] saturating_add(input logic [31:0] count, input logic [1:0] step);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

endmodule
