// Tile bank ownership formal harness

module dof_tile_bank_formal
  import dof_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    abort,
    input logic                    mask_en,
    input logic                    prior_load,
    input logic       [       1:0] levels,
    input logic                    prior_release,
    input logic                    planes_ok,
    input logic       [ DIM_W-1:0] width,
    input logic       [ DIM_W-1:0] height,
    input logic                    cmd_ready,
    input logic                    event_ready,
    input logic                    bank_ready,
    input logic                    release_valid,
    input logic                    release_bank,
    input logic                    frames_done,
    input logic                    prior_done,
    input logic                    tile_err,
    input row_owner_e [TILE_H-1:0] row_owner
);

  // Start in reset
  logic reset_seen;
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assume property (@(posedge clk) reset_seen || !rst_n);

  logic checking;
  assign checking = reset_seen && rst_n;

  // Unit under test
  dof_stream_if #(
      .T(rd_cmd_t)
  ) rd_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_stream_if #(
      .T(err_event_t)
  ) tile_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dof_bank_if bank (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic tile_begin;
  logic tile_bank;
  logic tile_left_pad;
  logic [COL_W-1:0] tile_col_last;
  logic busy;

  assign rd_cmd.ready = cmd_ready;
  assign tile_event.ready = event_ready;
  assign bank.ready = bank_ready;
  assign bank.release_valid = release_valid;
  assign bank.release_bank = release_bank;
  assign bank.prior_release = prior_release;

  // Follow the coarsest flow array like the loader does
  // The loader owns the array from job start and gives it up when it offers a bank, whose tile
  // already has its prior there, until the solver's prior_release for that tile.
  logic prior_owned;
  logic multi_level;

  assign multi_level = levels != 2'd1;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      prior_owned <= 1'b1;
    end else if (bank.valid) begin
      prior_owned <= 1'b0;
    end else if (prior_release) begin
      prior_owned <= 1'b1;
    end
  end

  dof_tile_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .abort        (abort),
      .tag          ('0),
      .prev_base    ('0),
      .cur_base     ('0),
      .next_base    ('0),
      .mask_base    ('0),
      .prior_base   ('0),
      .mask_en      (mask_en),
      .prior_load   (prior_load),
      .prior_shift  (levels - 2'd1),
      .prior_owned  (prior_owned),
      .planes_ok    (planes_ok),
      .width        (width),
      .height       (height),
      .depth12      (1'b0),
      .frame_stride ('0),
      .mask_stride  ('0),
      .flow_stride  ('0),
      .rd_cmd       (rd_cmd),
      .bank         (bank),
      .tile_event   (tile_event),
      .row_owner    (row_owner),
      .tile_begin   (tile_begin),
      .tile_bank    (tile_bank),
      .tile_left_pad(tile_left_pad),
      .tile_col_last(tile_col_last),
      .frames_done  (frames_done),
      .prior_done   (prior_done),
      .tile_err     (tile_err),
      .busy         (busy)
  );

  // Keep the job settings from start to start
  // Small frames keep tiles few, so the bounded depth reaches the reuse of both banks.
  logic [DIM_W-1:0] width_q;
  logic [DIM_W-1:0] height_q;
  logic mask_en_q;
  logic prior_load_q;
  logic [1:0] levels_q;

  always_ff @(posedge clk) begin
    width_q <= width;
    height_q <= height;
    mask_en_q <= mask_en;
    prior_load_q <= prior_load;
    levels_q <= levels;
  end

  assume property (@(posedge clk) !checking || start ||
                   (width == width_q && height == height_q && mask_en == mask_en_q &&
                    prior_load == prior_load_q && levels == levels_q));
  assume property (@(posedge clk) levels != 2'd0);
  assume property (@(posedge clk) width != '0 && height != '0);
  assume property (@(posedge clk) width <= DIM_W'(3 * CORE_W) && height <= DIM_W'(2 * CORE_H));

  // Follow each bank's owner from the hand-over
  // The loader owns a bank until it is taken, the solver from the take to its release. The
  // solver releases only banks it holds, and a job starts with the solver holding none.
  bank_owner_e [1:0] owner;
  logic [1:0] offered;

  always_comb begin
    offered = '0;
    if (bank.valid) begin
      offered[bank.desc.bank] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= {BANK_OWN_LOADER, BANK_OWN_LOADER};
    end else begin
      if (bank.valid && bank.ready) begin
        owner[bank.desc.bank] <= BANK_OWN_SOLVER;
      end
      if (bank.release_valid) begin
        owner[bank.release_bank] <= BANK_OWN_LOADER;
      end
    end
  end

  assume property (@(posedge clk) !checking || !release_valid || owner[release_bank] == BANK_OWN_SOLVER);
  assume property (@(posedge clk) !checking || !(release_valid && bank.valid && bank.ready &&
                                                 release_bank == bank.desc.bank));
  assume property (@(posedge clk) !checking || !start || owner == {BANK_OWN_LOADER, BANK_OWN_LOADER});
  assume property (@(posedge clk) !checking || !start || !busy);
  assume property (@(posedge clk) !checking || !abort || !start);

  // Check the loader's table against the hand-over
  assert property (@(posedge clk) !checking || u_seq.bank_owner == owner);

  // Check that an offered bank is the loader's
  assert property (@(posedge clk) !checking || !bank.valid || owner[bank.desc.bank] == BANK_OWN_LOADER);

  // Check that a tile starts in a bank nobody else holds
  assert property (@(posedge clk) !checking || !tile_begin ||
                   (owner[tile_bank] == BANK_OWN_LOADER && !offered[tile_bank]));

  // Check that the loading bank stays the loader's until offered
  // States 0 and 1 are the sequencer's idle and bank-wait states.
  logic loading;
  assign loading = 3'(u_seq.state_q) > 3'd1;

  assert property (@(posedge clk) !checking || !loading ||
                   (owner[tile_bank] == BANK_OWN_LOADER && !offered[tile_bank]));

  // Release the coarsest array only from the solver, once per tile, on multi-level jobs
  assume property (@(posedge clk) !checking || !prior_release || (multi_level && !prior_owned));
  assume property (@(posedge clk) !checking || !(prior_release && bank.valid && bank.ready));

  // Finish a tile's writes only after its last read command is taken
  assume property (@(posedge clk) !checking || !rd_cmd.valid || !(frames_done && prior_done));

  // Check that prior rows go to the coarsest array only while the loader owns it
  // A multi-level job writes the prior's rows into the array as their reads return, and the
  // tile is offered only after the last one, so the read command is where the rule is kept.
  logic prior_issue;

  assign prior_issue = rd_cmd.valid && rd_cmd.ready && rd_cmd.data.stream == STREAM_PRIOR;

  assert property (@(posedge clk) !checking || !prior_issue || !multi_level || prior_owned);
  assert property (@(posedge clk) !checking || !multi_level || !rd_cmd.valid ||
                   rd_cmd.data.stream != STREAM_PRIOR || (prior_owned && !bank.valid));
  assert property (@(posedge clk) !checking || !rd_cmd.valid ||
                   rd_cmd.data.stream != STREAM_PRIOR || prior_load);

  // Tie the sequencer's state to the rule
  // States 2 to 4 are the geometry, multiply and address steps, 5 and up issue and load.
  logic issuing;

  assign issuing = 3'(u_seq.state_q) >= 3'd5;

  assert property (@(posedge clk) !checking || !issuing || u_seq.plane_q != STREAM_PRIOR ||
                   prior_load);
  assert property (@(posedge clk) !checking || 3'(u_seq.state_q) != 3'd2 || u_seq.step_q < 4'd4);
  assert property (@(posedge clk) !checking || 3'(u_seq.state_q) != 3'd3 ||
                   32'(u_seq.step_q) < DIM_W);
  assert property (@(posedge clk) !checking || 3'(u_seq.state_q) != 3'd4 || u_seq.step_q < 4'd3);

  // Reach the second use of a bank
  logic [2:0] offers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offers <= '0;
    end else if (bank.valid && bank.ready && offers != '1) begin
      offers <= offers + 3'd1;
    end
  end

  cover property (@(posedge clk) checking && offers == 3'd3);
  cover property (@(posedge clk) checking && multi_level && offers == 3'd1 && prior_issue);

endmodule
