// SOR cascade local definitions

package dof_sor_pkg;
  import dof_pkg::*;

  // Row geometry
  localparam int unsigned MAX_PAIRS = TILE_W / LANES;
  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS);
  localparam int unsigned LAG_SLOTS = 3;
  localparam int unsigned SLOT_W = 2;

  // Row-lag word of one pixel pair
  typedef flow_t [LANES-1:0] flow_pair_t;
  typedef grad_t [LANES-1:0] grad_pair_t;

  typedef struct packed {
    grad_pair_t g;
    flow_pair_t f;
  } lag_word_t;

  // Core window of the pass in padded pixel coordinates, inclusive
  typedef struct packed {
    logic [ROW_W-1:0] row_first;
    logic [ROW_W-1:0] row_last;
    logic [COL_W-1:0] col_first;
    logic [COL_W-1:0] col_last;
  } core_window_t;

  // Gradient terms used by the pixel datapath
  typedef struct packed {
    logic w;
    logic [EXP_W-1:0] e;
    logic [RECIP_W-1:0] s1;
    logic signed [GRAD_W-1:0] itp;
    logic signed [GRAD_W-1:0] iy;
    logic signed [GRAD_W-1:0] ix;
  } pe_terms_t;

  // Spatial gradients
  typedef struct packed {
    logic signed [GRAD_W-1:0] iy;
    logic signed [GRAD_W-1:0] ix;
  } slope_t;

  // Reciprocal of the denominator
  typedef struct packed {
    logic w;
    logic [EXP_W-1:0] e;
    logic [RECIP_W-1:0] s1;
  } recip_t;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(LAG_SLOTS - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

endpackage
