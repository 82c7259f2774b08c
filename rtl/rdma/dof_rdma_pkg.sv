// Read DMA internal definitions

package dof_rdma_pkg;
  import dof_pkg::*;

  // Sizes
  localparam int unsigned BUFFER_DEPTH = 256;
  localparam int unsigned ROW_QUEUE_DEPTH = 32;
  localparam int unsigned ROW_BYTES_MAX = 8192;
  localparam int unsigned BYTES_M1_W = $clog2(ROW_BYTES_MAX);
  localparam int unsigned ROW_END_W = BYTES_M1_W + 1;
  localparam int unsigned ROW_BEATS_W = ROW_END_W - 4;
  localparam int unsigned BURST_LEN_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned INFLIGHT_W = $clog2(AXI_MAX_OUTSTANDING + 1);

  // Command sources, the check stream first in issue priority
  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_LOADER = 0;
  localparam int unsigned SOURCE_CHECK = 1;

  // Row descriptor from the burst generator to the realigner
  typedef struct packed {
    // row of the check stream, whose beats leave on check_beat
    logic                   check;
    stream_e                stream;
    logic [TILE_X_W-1:0]    tx;
    logic [TILE_Y_W-1:0]    ty;
    // byte offset of the row start in its first beat
    logic [3:0]             offset;
    // AXI beats of the row minus one
    logic [ROW_BEATS_W-1:0] in_beats_m1;
    // one more output beat than input beats remains after the last input beat
    logic                   extra_beat;
    logic [3:0]             last_bytes_m1;
    logic                   cmd_last;
  } row_desc_t;

endpackage
