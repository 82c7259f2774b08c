// Dandiya-OFE shared definitions

package dof_pkg;

  // Bus widths
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_DEFAULT = 4'b0011;

  // Pixel lanes and tile geometry
  localparam int unsigned LANES = 2;
  localparam int unsigned LEVELS = 3;
  localparam int unsigned CORE_W = 224;
  localparam int unsigned CORE_H = 160;
  localparam int unsigned HALO = 16;
  localparam int unsigned TILE_W = CORE_W + 2 * HALO;
  localparam int unsigned TILE_H = CORE_H + 2 * HALO;
  localparam int unsigned TILE_PIXELS = TILE_W * TILE_H;
  localparam int unsigned COL_W = 8;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned WARP_REACH = 16;
  localparam int unsigned ITERS_PER_PASS = 8;
  localparam int unsigned SOR_STAGES = ITERS_PER_PASS;

  // Frame limits
  localparam int unsigned FRAME_MIN = 32;
  localparam int unsigned FRAME_MAX = 4096;
  localparam int unsigned DIM_W = 13;
  localparam int unsigned TILE_X_W = 5;
  localparam int unsigned TILE_Y_W = 5;
  localparam int unsigned STRIDE_W = 24;
  localparam int unsigned COUNT_W = 16;

  // Number formats
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned FLOW_W = 16;
  localparam int unsigned FLOW_FRAC = 8;
  localparam int unsigned OUT_FRAC = 5;
  localparam int unsigned GRAD_W = 15;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned Q_W = 24;
  localparam int unsigned SQ_W = 24;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned CONF_W = 8;

  // Jobs and logging
  localparam int unsigned TAG_W = 16;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned ERRLOG_DEPTH = 16;
  localparam int unsigned PSETS = 4;
  localparam int unsigned PSET_W = $clog2(PSETS);
  localparam int unsigned CAMERAS = 4;
  localparam int unsigned CAMERA_W = $clog2(CAMERAS);
  localparam int unsigned CTX_COUNT_W = 16;

  // Tile memory words
  localparam int unsigned FRAME_WORD_PX = 8;
  localparam int unsigned FRAME_WORD_W = FRAME_WORD_PX * SAMPLE_W;
  localparam int unsigned FRAME_WORDS = TILE_PIXELS / FRAME_WORD_PX;
  localparam int unsigned FRAME_ADDR_W = $clog2(FRAME_WORDS);
  localparam int unsigned MASK_WORD_PX = 32;
  localparam int unsigned MASK_WORDS = TILE_PIXELS / MASK_WORD_PX;
  localparam int unsigned MASK_ADDR_W = $clog2(MASK_WORDS);
  localparam int unsigned REC_WORD_PX = 8;
  localparam int unsigned REC_W = 64;
  localparam int unsigned REC_WORD_W = REC_WORD_PX * REC_W;
  localparam int unsigned REC_WORDS = TILE_PIXELS / REC_WORD_PX;
  localparam int unsigned REC_ADDR_W = $clog2(REC_WORDS);

  // Coarse levels
  localparam int unsigned L1_W = TILE_W / 2;
  localparam int unsigned L1_H = TILE_H / 2;
  localparam int unsigned L2_W = TILE_W / 4;
  localparam int unsigned L2_H = TILE_H / 4;
  localparam int unsigned L1_PIXELS = L1_W * L1_H;
  localparam int unsigned L2_PIXELS = L2_W * L2_H;

  // Coarse frame planes
  // A word holds eight samples, each with its own frame's bad flag above it. The L1 rows come
  // first (16 words a row), then the L2 rows (8 words a row).
  localparam int unsigned CFRAME_PX_W = SAMPLE_W + 1;
  localparam int unsigned CFRAME_WORD_W = FRAME_WORD_PX * CFRAME_PX_W;
  localparam int unsigned CFRAME_L2_BASE = L1_PIXELS / FRAME_WORD_PX;
  localparam int unsigned CFRAME_WORDS = (L1_PIXELS + L2_PIXELS) / FRAME_WORD_PX;
  localparam int unsigned CFRAME_ADDR_W = $clog2(CFRAME_WORDS);

  // Coarse flow arrays
  // A word holds four pixels of solver state. The L1 array takes addresses from 0 (32 words a
  // row), the L2 array from CFLOW_L2_BASE (16 words a row).
  localparam int unsigned CFLOW_WORD_PX = 4;
  localparam int unsigned CFLOW_L2_BASE = L1_PIXELS / CFLOW_WORD_PX;
  localparam int unsigned CFLOW_WORDS = (L1_PIXELS + L2_PIXELS) / CFLOW_WORD_PX;
  localparam int unsigned CFLOW_ADDR_W = $clog2(CFLOW_WORDS);
  localparam int unsigned CFLOW_READ_LATENCY = 3;

  // Record flag bits
  localparam int unsigned FLAG_WZERO = 0;
  localparam int unsigned FLAG_WARP_INVALID = 1;
  localparam int unsigned FLAG_INPUT_BAD = 2;
  localparam int unsigned FLAG_FLOW_SAT = 3;
  localparam int unsigned FLAG_READ_ERR = 4;
  localparam int unsigned FLAG_UNSETTLED = 5;
  localparam int unsigned FLAG_PRIOR_REJ = 6;
  localparam int unsigned FLAG_OCCLUDED = 7;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROGRESS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_DONE_COUNT = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_LAST_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_LAST_CYCLES = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERRLOG_COUNT = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERRLOG_HEAD = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERRLOG_POP = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_FLUSH = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_INVALIDATE = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_PREV_LO = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_CUR_LO = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_NEXT_LO = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_PRIOR_LO = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_MASK_LO = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_OUT_LO = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_STATS_LO = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_CTRL = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_PUSH = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] REG_PSET0 = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_PSET1 = 12'h180;
  localparam logic [AXIL_ADDR_W-1:0] REG_PSET2 = 12'h200;
  localparam logic [AXIL_ADDR_W-1:0] REG_PSET3 = 12'h280;
  localparam int unsigned PSET_STRIDE = 'h80;

  // Camera contexts, one block of CTX_STRIDE bytes per camera
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX0 = 12'h080;
  localparam int unsigned CTX_STRIDE = 'h20;
  localparam logic [4:0] CTX_STATE = 5'h00;
  localparam logic [4:0] CTX_UPDATES = 5'h04;
  localparam logic [4:0] CTX_BASE_LO = 5'h08;
  localparam logic [4:0] CTX_BASE_HI = 5'h0C;
  localparam logic [4:0] CTX_SIZE = 5'h10;
  localparam logic [4:0] CTX_FLOW_STRIDE = 5'h14;
  localparam logic [AXIL_ADDR_W-1:0] PSET_SPAN = 12'h080;

  // Offsets inside a parameter set
  localparam logic [6:0] PAR_FRAME_SIZE = 7'h00;
  localparam logic [6:0] PAR_FORMAT = 7'h04;
  localparam logic [6:0] PAR_FRAME_STRIDE = 7'h08;
  localparam logic [6:0] PAR_MASK_STRIDE = 7'h0C;
  localparam logic [6:0] PAR_FLOW_STRIDE = 7'h10;
  localparam logic [6:0] PAR_PASSES = 7'h14;
  localparam logic [6:0] PAR_SOLVER = 7'h18;
  localparam logic [6:0] PAR_ALPHA_SQ = 7'h1C;
  localparam logic [6:0] PAR_LAMBDA_SQ = 7'h20;
  localparam logic [6:0] PAR_STOP_THRESH = 7'h24;
  localparam logic [6:0] PAR_DIV_THRESH = 7'h28;
  localparam logic [6:0] PAR_REJECT_THRESH = 7'h2C;
  localparam logic [6:0] PAR_GRAD = 7'h30;
  localparam logic [6:0] PAR_SAT_CODE = 7'h34;
  localparam logic [6:0] PAR_CONF = 7'h38;
  localparam logic [6:0] PAR_STATS = 7'h3C;
  localparam logic [6:0] PAR_WTIMEOUT = 7'h40;
  localparam logic [6:0] PAR_FB_ALPHA = 7'h44;
  localparam logic [6:0] PAR_FB_BETA = 7'h48;
  localparam logic [6:0] PAR_FB_CONF_CAP = 7'h4C;

  // Forward-backward check formats
  localparam int unsigned FB_ALPHA_W = 16;
  localparam int unsigned FB_ALPHA_FRAC = 16;
  localparam int unsigned FB_BETA_W = 16;
  // FB_BETA has 4 fractional bits of square pixels, the test 10
  localparam int unsigned FB_BETA_SHIFT = 6;
  // larger flow components, in record units, leave a pixel unchecked
  localparam int unsigned FB_FLOW_LIMIT = 512;
  // cycles from a tap read of the check ring to its data
  localparam int unsigned FB_TAP_LATENCY = 3;
  localparam int unsigned FB_TAPS = 4;

  localparam logic [31:0] ID_VALUE = 32'h444F_4602;

  // Interrupt status bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_ABORTED = 2;
  localparam int unsigned IRQ_LOGGED = 3;
  localparam int unsigned IRQ_WTIMEOUT = 4;
  localparam int unsigned IRQ_ABORT_IGNORED = 5;
  localparam int unsigned IRQ_LOG_OVERFLOW = 6;
  localparam int unsigned IRQ_BITS = 7;

  // Last-status bits
  localparam int unsigned LAST_DONE = 0;
  localparam int unsigned LAST_READ_ERR = 1;
  localparam int unsigned LAST_WRITE_ERR = 2;
  localparam int unsigned LAST_WTIMEOUT = 3;
  localparam int unsigned LAST_ABORTED = 4;
  localparam int unsigned LAST_ILLEGAL = 5;
  localparam int unsigned LAST_NO_PRIOR = 6;

  // Error log codes
  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_READ = 4'd1,
    ERR_WRITE = 4'd2,
    ERR_WTIMEOUT = 4'd3,
    ERR_QUEUE_FULL = 4'd4,
    ERR_PARAM_BUSY = 4'd5,
    ERR_DUP_TAG = 4'd6,
    ERR_ILLEGAL = 4'd7,
    ERR_ABORT_IGNORED = 4'd8,
    ERR_CHECK_READ = 4'd9,
    ERR_CONTEXT_MISS = 4'd10
  } err_code_e;

  localparam logic [TILE_X_W-1:0] STATS_TILE = '1;

  // Read streams
  typedef enum logic [2:0] {
    STREAM_PREV  = 3'd0,
    STREAM_CUR   = 3'd1,
    STREAM_NEXT  = 3'd2,
    STREAM_MASK  = 3'd3,
    STREAM_PRIOR = 3'd4,
    STREAM_CHECK = 3'd5
  } stream_e;

  // Omega codes
  typedef enum logic [1:0] {
    OMEGA_1_00 = 2'd0,
    OMEGA_1_25 = 2'd1,
    OMEGA_1_50 = 2'd2,
    OMEGA_1_75 = 2'd3
  } omega_e;

  // Shadowed parameter set
  typedef struct packed {
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    logic depth12;
    logic [1:0] levels;
    logic [STRIDE_W-1:0] frame_stride;
    logic [STRIDE_W-1:0] mask_stride;
    logic [STRIDE_W-1:0] flow_stride;
    logic [3:0] passes_l2;
    logic [3:0] passes_l1;
    logic [3:0] passes_l0;
    omega_e omega;
    logic guard_en;
    logic [SQ_W-1:0] alpha_sq;
    logic [SQ_W-1:0] lambda_sq;
    logic [15:0] stop_thresh;
    logic [15:0] div_thresh;
    logic [15:0] reject_thresh;
    logic signed [7:0] k0;
    logic signed [7:0] k1;
    logic [3:0] shift_s;
    logic [3:0] shift_t;
    logic [7:0] sat8;
    logic [SAMPLE_W-1:0] sat12;
    logic [3:0] conf_gshift;
    logic [3:0] conf_rshift;
    logic [3:0] stats_shift;
    logic [31:0] wtimeout;
    logic [FB_ALPHA_W-1:0] fb_alpha;
    logic [FB_BETA_W-1:0] fb_beta;
    logic [CONF_W-1:0] fb_conf_cap;
  } params_t;

  // Prior sources of a job
  typedef enum logic [1:0] {
    PRIOR_NONE    = 2'd0,
    PRIOR_ADDRESS = 2'd1,
    PRIOR_CONTEXT = 2'd2
  } prior_src_e;

  // Queued job, as pushed
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] prev_base;
    logic [AXI_ADDR_W-1:0] cur_base;
    logic [AXI_ADDR_W-1:0] next_base;
    logic [AXI_ADDR_W-1:0] prior_base;
    logic [AXI_ADDR_W-1:0] mask_base;
    logic [AXI_ADDR_W-1:0] out_base;
    logic [AXI_ADDR_W-1:0] stats_base;
    logic [TAG_W-1:0] tag;
    logic [PSET_W-1:0] pset;
    prior_src_e prior_src;
    logic mask_en;
    logic stats_en;
    logic fb_en;
    logic ctx_update;
    logic [CAMERA_W-1:0] camera;
  } queued_job_t;

  // Camera context
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [CTX_COUNT_W-1:0] updates;
    logic [AXI_ADDR_W-1:0] base;
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    logic [STRIDE_W-1:0] flow_stride;
  } context_t;

  // Started job with its prior resolved, as the units see it
  // The units take prior_en and prior_base as resolved and never see cameras. source_word is
  // statistics word 25, written as it is.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] prev_base;
    logic [AXI_ADDR_W-1:0] cur_base;
    logic [AXI_ADDR_W-1:0] next_base;
    logic [AXI_ADDR_W-1:0] prior_base;
    logic [AXI_ADDR_W-1:0] mask_base;
    logic [AXI_ADDR_W-1:0] out_base;
    logic [AXI_ADDR_W-1:0] stats_base;
    logic [TAG_W-1:0] tag;
    logic prior_en;
    logic mask_en;
    logic stats_en;
    logic fb_en;
    logic [31:0] source_word;
  } job_t;

  // Solver state of one pixel
  typedef struct packed {
    logic signed [FLOW_W-1:0] x;
    logic signed [FLOW_W-1:0] v;
    logic signed [FLOW_W-1:0] u;
  } flow_t;

  // Prior record of the check ring
  typedef struct packed {
    // the AXI beat of the record failed
    logic err;
    // the record's conf is not zero
    logic valid;
    logic signed [FLOW_W-1:0] v;
    logic signed [FLOW_W-1:0] u;
  } fb_tap_t;

  // Output and L0 record
  typedef struct packed {
    logic [7:0] flags;
    logic [CONF_W-1:0] conf;
    logic signed [FLOW_W-1:0] xi;
    logic signed [FLOW_W-1:0] v;
    logic signed [FLOW_W-1:0] u;
  } record_t;

  // Per-pixel flags that travel with the gradient word
  typedef struct packed {
    logic input_bad;
    logic warp_invalid;
  } pix_flags_t;

  // Gradient word
  typedef struct packed {
    pix_flags_t flags;
    logic w;
    logic [EXP_W-1:0] e;
    logic [RECIP_W-1:0] s1;
    logic signed [GRAD_W-1:0] itp;
    logic signed [GRAD_W-1:0] iy;
    logic signed [GRAD_W-1:0] ix;
  } grad_t;

  // Tile descriptor
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    logic first_tile;
    logic last_tile;
    logic bank;
    // In-frame bounds per level, padded coordinates, inclusive
    logic [LEVELS-1:0][COL_W-1:0] col_first;
    logic [LEVELS-1:0][COL_W-1:0] col_last;
    logic [LEVELS-1:0][ROW_W-1:0] row_first;
    logic [LEVELS-1:0][ROW_W-1:0] row_last;
    // In-frame core pixel count per level
    logic [LEVELS-1:0][COUNT_W-1:0] core_count;
    logic read_err;
    logic diverged;
    logic prior_rej;
    logic pass_limit;
  } tile_desc_t;

  // Pass kinds
  typedef enum logic [1:0] {
    PASS_FUSED   = 2'd0,
    PASS_STORED  = 2'd1,
    PASS_MEASURE = 2'd3
  } pass_kind_e;

  // Flow source of the first pass of a level
  typedef enum logic [1:0] {
    SRC_ZERO = 2'd0,
    SRC_PRIOR = 2'd1,
    SRC_UPSAMPLE = 2'd2,
    SRC_ARRAY = 2'd3
  } flow_src_e;

  // Pass descriptor
  typedef struct packed {
    pass_kind_e kind;
    flow_src_e src;
    logic [1:0] level;
    logic [3:0] pass_index;
    logic first_of_level;
    logic last_of_level;
    logic final_pass;
    // frames t-1 and t+1 are compensated by the propagation stream
    logic warp;
    omega_e omega;
    logic bank;
  } pass_t;

  // Beats of two adjacent pixels carry the padded-tile row and the column of lane 0

  // Frame word of the tile bank: eight adjacent pixels of t-1 (0), t (1) and t+1 (2)
  typedef struct packed {
    logic [ROW_W-1:0] row;
    // column of pixel 0
    logic [COL_W-1:0] col;
    logic [2:0][FRAME_WORD_PX-1:0][SAMPLE_W-1:0] sample;
    // each frame's own bad flag of the pixel
    logic [2:0][FRAME_WORD_PX-1:0] bad;
    logic eol;
    logic eop;
  } frame_word_t;

  // Frame sample beat: t-1, t, t+1 of two adjacent pixels
  // prev and next are the compensated samples on passes that warp.
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [LANES-1:0][SAMPLE_W-1:0] prev;
    logic [LANES-1:0][SAMPLE_W-1:0] cur;
    logic [LANES-1:0][SAMPLE_W-1:0] next;
    // sample invalid per lane of t-1, t, t+1 as the gradient filter uses them
    logic [LANES-1:0][2:0] bad;
    // bad flag per lane of t-1, t, t+1 at the pixel's own position
    logic [LANES-1:0][2:0] raw_bad;
    // propagation flow per lane
    logic [LANES-1:0][FLOW_W-1:0] up;
    logic [LANES-1:0][FLOW_W-1:0] vp;
    logic [LANES-1:0][FLOW_W-1:0] xp;
    // compensated sample invalid per lane, t-1 and t+1
    logic [LANES-1:0][1:0] warp_invalid;
    logic eol;
    logic eop;
  } frame_beat_t;

  // Gradient beat
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    grad_t [LANES-1:0] g;
    flow_t [LANES-1:0] prop;
    logic eol;
    logic eop;
  } grad_beat_t;

  // Flow beat
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    flow_t [LANES-1:0] f;
    logic eol;
    logic eop;
  } flow_beat_t;

  // SOR cascade output beat
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    flow_t [LANES-1:0] f;
    grad_t [LANES-1:0] g;
    logic [LANES-1:0] sat;
    logic eol;
    logic eop;
  } sor_beat_t;

  // 2-D read command
  typedef struct packed {
    stream_e stream;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    logic [AXI_ADDR_W-1:0] base;
    logic [15:0] row_bytes;
    logic [ROW_W:0] rows;
    logic [STRIDE_W+1:0] stride;
  } rd_cmd_t;

  // Realigned read beat: byte 0 is the first byte of the row segment
  typedef struct packed {
    stream_e stream;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    logic [AXI_DATA_W-1:0] data;
    logic [4:0] nbytes;
    logic err;
    logic row_last;
    logic cmd_last;
  } rd_beat_t;

  // Write command: one row segment of 16-byte aligned address
  typedef struct packed {
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
    logic [AXI_ADDR_W-1:0] addr;
    logic [15:0] bytes;
    // last command of the job
    logic job_last;
  } wr_cmd_t;

  // Write beat
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } wr_beat_t;

  // Error event
  typedef struct packed {
    err_code_e code;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } err_event_t;

  // Owners of an L0 record array row
  typedef enum logic [1:0] {
    ROW_OWN_LOADER = 2'd0,
    ROW_OWN_SOLVER = 2'd1,
    ROW_OWN_DRAIN  = 2'd2
  } row_owner_e;

  // Owners of a tile bank
  typedef enum logic [1:0] {
    BANK_OWN_LOADER = 2'd0,
    BANK_OWN_SOLVER = 2'd1
  } bank_owner_e;

  function automatic logic signed [FLOW_W-1:0] sat16(input logic signed [47:0] value);
    if (value > 48'sd32767) begin
      return 16'sh7fff;
    end
    if (value < -48'sd32768) begin
      return 16'sh8000;
    end
    return value[FLOW_W-1:0];
  endfunction

endpackage
