// Tile memory checker

module dof_tmem_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input logic tmem_idle,

    input logic                        frame_wr_valid,
    input logic                        frame_wr_ready,
    input logic [1+2+FRAME_ADDR_W-1:0] frame_wr_addr,
    input logic                        reader_busy,
    input logic                        reader_bank,
    input logic                        read_en,
    input logic [    FRAME_ADDR_W-1:0] read_word,
    input logic                        read_coarse,
    input logic [   CFRAME_ADDR_W-1:0] read_coarse_word,

    input logic [3:0]                 rec_valid,
    input logic [3:0]                 rec_ready,
    input logic [3:0]                 rec_we,
    input logic [3:0][REC_ADDR_W-1:0] rec_addr,
    input logic [3:0]                 rec_rsp_valid,

    input row_owner_e [TILE_H-1:0] row_owner,
    input logic                    loader_done_valid,
    input logic       [ ROW_W-1:0] loader_done_row,
    input logic                    solver_release,
    input logic                    drain_done_valid,
    input logic       [ ROW_W-1:0] drain_done_row,

    input logic              pass_start,
    input pass_kind_e        pass_kind,
    input logic        [1:0] pass_level,
    input logic              words_valid,
    input logic              words_ready,
    input frame_word_t       words_data
);

  // Slot order of the record array clients
  localparam int unsigned PORT_LOADER = 0;
  localparam int unsigned PORT_SOURCE = 1;
  localparam int unsigned PORT_FORMER = 2;
  localparam int unsigned PORT_DRAIN = 3;
  localparam int unsigned REC_ROW_SHIFT = $clog2(TILE_W / REC_WORD_PX);
  localparam int unsigned REC_LATENCY = 3;

  logic all_solver;
  logic reader_pass;
  logic [3:0] rec_read;
  row_owner_e [3:0] required_owner;
  logic [3:0][ROW_W-1:0] rec_row;
  logic reading_q;
  int pass_words_q;
  logic [COL_W-1:0] last_word_col_q;
  logic [ROW_W-1:0] last_row_q;
  logic word_seen_q;
  logic [ROW_W-1:0] last_row_seen_q;
  logic [COL_W-1:0] last_col_seen_q;
  int words_q;

  // Summarize the table
  always_comb begin
    all_solver = 1'b1;
    for (int row = 0; row < TILE_H; row++) begin
      if (row_owner[row] != ROW_OWN_SOLVER) begin
        all_solver = 1'b0;
      end
    end
  end

  assign required_owner = {ROW_OWN_DRAIN, ROW_OWN_SOLVER, ROW_OWN_SOLVER, ROW_OWN_LOADER};

  for (genvar port = 0; port < 4; port++) begin : g_port
    assign rec_row[port]  = ROW_W'(rec_addr[port] >> REC_ROW_SHIFT);
    assign rec_read[port] = rec_valid[port] && rec_ready[port] && !rec_we[port];

    // Check the row owner of every access
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[port] && rec_ready[port] |->
                     32'(rec_addr[port]) < REC_WORDS &&
                     row_owner[rec_row[port]] == required_owner[port])
    else
      $error(
          "dof_tmem: record port %0d accessed row %0d owned by %0d",
          port,
          rec_row[port],
          row_owner[rec_row[port]]
      );

    // Check the fixed read latency
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_read[port] |-> ##REC_LATENCY rec_rsp_valid[port])
    else $error("dof_tmem: record port %0d response late", port);

    assert property (@(posedge clk) disable iff (!rst_n) rec_rsp_valid[port] |-> $past(
        rec_read[port], REC_LATENCY
    ))
    else $error("dof_tmem: record port %0d response without a read", port);
  end

  // Check the direction of each client
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!rec_valid[PORT_LOADER] || rec_we[PORT_LOADER]) &&
                   (!rec_valid[PORT_FORMER] || rec_we[PORT_FORMER]) &&
                   (!rec_valid[PORT_SOURCE] || !rec_we[PORT_SOURCE]) &&
                   (!rec_valid[PORT_DRAIN] || !rec_we[PORT_DRAIN]))
  else $error("dof_tmem: record port used in the wrong direction");

  // Check ownership transitions
  assert property (@(posedge clk) disable iff (!rst_n || start)
                   loader_done_valid |-> row_owner[loader_done_row] == ROW_OWN_LOADER)
  else
    $error(
        "dof_tmem: loader_done for row %0d owned by %0d",
        loader_done_row,
        row_owner[loader_done_row]
    );

  assert property (@(posedge clk) disable iff (!rst_n || start)
                   drain_done_valid |-> row_owner[drain_done_row] == ROW_OWN_DRAIN)
  else
    $error(
        "dof_tmem: drain_done for row %0d owned by %0d", drain_done_row, row_owner[drain_done_row]
    );

  assert property (@(posedge clk) disable iff (!rst_n || start) solver_release |-> all_solver)
  else $error("dof_tmem: solver_release with rows the solver does not own");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(loader_done_valid && drain_done_valid && loader_done_row == drain_done_row))
  else $error("dof_tmem: two hand-overs of row %0d in one cycle", loader_done_row);

  // Check the banks
  assign reader_pass = pass_start && pass_kind != PASS_STORED;

  assert property (@(posedge clk) disable iff (!rst_n)
                   frame_wr_valid && frame_wr_ready && reader_busy |->
                   frame_wr_addr[1+2+FRAME_ADDR_W-1] != reader_bank)
  else $error("dof_tmem: loader write to bank %0d while the frame reader reads it", reader_bank);

  assert property (@(posedge clk) disable iff (!rst_n || abort) reader_pass |-> !reader_busy)
  else $error("dof_tmem: pass started while the frame reader is busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_en |-> (read_coarse ? 32'(read_coarse_word) < CFRAME_WORDS :
                                32'(read_word) < FRAME_WORDS))
  else $error("dof_tmem: frame reader address out of range");

  // Keep the geometry of the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_words_q <= 0;
      last_word_col_q <= '0;
      last_row_q <= '0;
      reading_q <= 1'b0;
    end else if (pass_start) begin
      pass_words_q <= FRAME_WORDS >> (2 * pass_level);
      last_word_col_q <= COL_W'((TILE_W >> pass_level) - FRAME_WORD_PX);
      last_row_q <= ROW_W'((TILE_H >> pass_level) - 1);
      reading_q <= reader_pass;
    end
  end

  // Check the word stream
  assert property (@(posedge clk) disable iff (!rst_n)
                   words_valid && !words_ready && !abort |=> words_valid && $stable(
      words_data
  ))
  else $error("dof_tmem: frame word changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   words_valid |-> reading_q && words_data.col[2:0] == 3'd0 &&
                   words_data.col <= last_word_col_q && words_data.row <= last_row_q &&
                   words_data.eol == (words_data.col == last_word_col_q) &&
                   words_data.eop == (words_data.eol && words_data.row == last_row_q))
  else
    $error(
        "dof_tmem: frame word at row %0d column %0d misplaced or misflagged",
        words_data.row,
        words_data.col
    );

  always_ff @(posedge clk) begin
    if (!rst_n || abort || pass_start) begin
      word_seen_q <= 1'b0;
      words_q <= 0;
    end else if (words_valid && words_ready) begin
      word_seen_q <= !words_data.eop;
      last_row_seen_q <= words_data.row;
      last_col_seen_q <= words_data.col;
      words_q <= words_data.eop ? 0 : words_q + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   words_valid && words_ready && !word_seen_q |->
                   words_data.row == '0 && words_data.col == '0)
  else $error("dof_tmem: pass began at row %0d column %0d", words_data.row, words_data.col);

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   words_valid && words_ready && word_seen_q |->
                   (words_data.row == last_row_seen_q &&
                    words_data.col == last_col_seen_q + COL_W'(FRAME_WORD_PX)) ||
                   (words_data.row == last_row_seen_q + ROW_W'(1) && words_data.col == '0))
  else
    $error(
        "dof_tmem: frame word at row %0d column %0d out of raster order",
        words_data.row,
        words_data.col
    );

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   words_valid && words_ready && words_data.eop |-> words_q == pass_words_q - 1)
  else $error("dof_tmem: pass ended after %0d words", words_q + 1);

  // Check idle
  assert property (@(posedge clk) disable iff (!rst_n)
                   tmem_idle |-> !words_valid && !reader_busy && rec_rsp_valid == '0)
  else $error("dof_tmem: idle with work in flight");

  // Cover the loader writing a prior row while the drain still holds other rows
  logic drain_holds_row;

  always_comb begin
    drain_holds_row = 1'b0;
    for (int row = 0; row < int'(TILE_H); row++) begin
      if (row_owner[row] == ROW_OWN_DRAIN) begin
        drain_holds_row = 1'b1;
      end
    end
  end

  cov_tmem_prior_during_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rec_valid[0] && rec_ready[0] && rec_we[0] && drain_holds_row);

  cov_tmem_read_coarse_plane :
  cover property (@(posedge clk) disable iff (!rst_n) read_en && read_coarse);

endmodule
