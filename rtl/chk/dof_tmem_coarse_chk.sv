// Coarse array checker

module dof_tmem_coarse_chk
  import dof_pkg::*;
#(
    localparam int unsigned WORD_W = CFLOW_WORD_PX * $bits(flow_t)
) (
    input logic clk,
    input logic rst_n,

    // Job and ownership of the coarsest array
    input logic       job_start,
    input logic       abort,
    input logic [1:0] levels,
    input logic       bank_valid,
    input logic       bank_ready,
    input logic       prior_release,

    // Pass control
    input logic             pass_start,
    input pass_kind_e       pass_kind,
    input flow_src_e        pass_source,
    input logic       [1:0] pass_level,
    input logic             pass_first,
    input logic             coarse_done,

    // Stage 7 beats and stored gradient beats
    input logic       sink_valid,
    input logic       sink_ready,
    input sor_beat_t  sink_data,
    input logic       stored_valid,
    input logic       stored_ready,
    input grad_beat_t stored_data,

    // Flow array reads and prior writes
    input logic                    read_valid,
    input logic                    read_ready,
    input logic                    read_we,
    input logic [CFLOW_ADDR_W-1:0] read_addr,
    input logic                    read_rsp_valid,
    input logic [      WORD_W-1:0] read_rsp_data,
    input logic                    prior_valid,
    input logic                    prior_ready,
    input logic                    prior_we,
    input logic [CFLOW_ADDR_W-1:0] prior_addr,
    input logic [      WORD_W-1:0] prior_wdata,
    input logic                    prior_rsp_valid
);

  localparam int unsigned DONE_WINDOW = 8;
  localparam int unsigned INDEX_W = $clog2(L1_PIXELS);

  // Locate words and pixels of the flow arrays
  function automatic int level_of_address(input logic [CFLOW_ADDR_W-1:0] address);
    return int'(address) < int'(CFLOW_L2_BASE) ? 1 : 2;
  endfunction

  function automatic int local_address(input logic [CFLOW_ADDR_W-1:0] address);
    if (int'(address) < int'(CFLOW_L2_BASE)) begin
      return int'(address);
    end
    return int'(address) - int'(CFLOW_L2_BASE);
  endfunction

  function automatic int words_per_row(input int level);
    return int'(TILE_W >> level) / int'(CFLOW_WORD_PX);
  endfunction

  function automatic logic [INDEX_W-1:0] pixel_index(input int row, input int col);
    return INDEX_W'(row * int'(L1_W) + col);
  endfunction

  // Follow the passes
  logic coarse_open;
  logic stored_open;
  logic eop_taken;
  int done_wait;
  int sink_row;
  int sink_col;
  int stored_row;
  int stored_col;
  int level_rows;
  int level_cols;
  logic [1:0] open_level;
  flow_src_e open_source;
  logic open_first;
  logic reads_in_place;
  logic read_seen;
  int highest_read;
  logic write_seen;
  int highest_write;

  logic sink_take;
  logic stored_take;
  logic read_take;
  logic prior_take;
  logic coarse_pass;

  assign sink_take   = sink_valid && sink_ready;
  assign stored_take = stored_valid && stored_ready;
  assign read_take   = read_valid && read_ready;
  assign prior_take  = prior_valid && prior_ready;
  assign coarse_pass = pass_level != 2'd0 && pass_kind != PASS_MEASURE;

  // Saturation flags only matter to the L0 record former.
  logic unused_sink_sat;

  assign unused_sink_sat = ^sink_data.sat;

  always @(posedge clk) begin
    if (!rst_n) begin
      coarse_open <= 1'b0;
      stored_open <= 1'b0;
      eop_taken <= 1'b0;
      done_wait <= 0;
      sink_row <= 0;
      sink_col <= 0;
      stored_row <= 0;
      stored_col <= 0;
      level_rows <= 0;
      level_cols <= 0;
      open_level <= '0;
      open_source <= SRC_ZERO;
      open_first <= 1'b0;
      reads_in_place <= 1'b0;
      read_seen <= 1'b0;
      highest_read <= 0;
      write_seen <= 1'b0;
      highest_write <= 0;
    end else begin
      if (pass_start) begin
        coarse_open <= coarse_pass;
        stored_open <= pass_kind == PASS_STORED;
        eop_taken <= 1'b0;
        done_wait <= 0;
        sink_row <= 0;
        sink_col <= 0;
        stored_row <= 0;
        stored_col <= 0;
        level_rows <= int'(TILE_H >> pass_level);
        level_cols <= int'(TILE_W >> pass_level);
        open_level <= pass_level;
        open_source <= pass_source;
        open_first <= pass_first;
        reads_in_place <= pass_source == SRC_PRIOR || pass_source == SRC_ARRAY;
        read_seen <= 1'b0;
        highest_read <= 0;
        write_seen <= 1'b0;
        highest_write <= 0;
      end else begin
        if (sink_take) begin
          sink_col <= (sink_col + int'(LANES) == level_cols) ? 0 : sink_col + int'(LANES);
          sink_row <= (sink_col + int'(LANES) == level_cols) ? sink_row + 1 : sink_row;
          if (sink_data.eop) begin
            eop_taken <= 1'b1;
          end
          if (sink_data.col[1]) begin
            write_seen <= 1'b1;
            highest_write <= sink_row * words_per_row(int'(open_level)) + sink_col / 4;
          end
        end
        if (stored_take) begin
          stored_col <= (stored_col + int'(LANES) == level_cols) ? 0 : stored_col + int'(LANES);
          stored_row <= (stored_col + int'(LANES) == level_cols) ? stored_row + 1 : stored_row;
          if (stored_data.eop) begin
            stored_open <= 1'b0;
          end
        end
        if (eop_taken && !coarse_done) begin
          done_wait <= done_wait + 1;
        end
        if (coarse_done) begin
          coarse_open <= 1'b0;
          eop_taken   <= 1'b0;
        end
        if (read_take && level_of_address(read_addr) == int'(open_level)) begin
          read_seen <= 1'b1;
          if (local_address(read_addr) > highest_read) begin
            highest_read <= local_address(read_addr);
          end
        end
      end
      if (abort) begin
        coarse_open <= 1'b0;
        stored_open <= 1'b0;
        eop_taken   <= 1'b0;
      end
    end
  end

  // Follow the owner of the coarsest array
  // The loader owns it from job start and again after each prior_release, the solver from each
  // bank take.
  logic loader_owns;
  logic [1:0] coarsest;

  assign coarsest = levels - 2'd1;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      loader_owns <= 1'b1;
    end else if (bank_valid && bank_ready) begin
      loader_owns <= 1'b0;
    end else if (prior_release) begin
      loader_owns <= 1'b1;
    end
  end

  // Model the arrays
  // Contents follow the accepted writes pixel by pixel, so a read or a stored beat is compared
  // with what the contract says was written there. Pixels never written are not compared. A read
  // sees the writes accepted before it, so the model takes its writes after the edge.
  flow_t model_flow[2][L1_PIXELS];
  grad_t model_grad[2][L1_PIXELS];
  logic flow_known[2][L1_PIXELS];
  logic grad_known[2][L1_PIXELS];

  logic [2:0] read_history;
  logic [WORD_W-1:0] expected_history[3];
  logic [WORD_W-1:0] mask_history[3];
  logic stored_mismatch;
  int mismatch_row;
  int mismatch_col;

  always @(posedge clk) begin
    logic [WORD_W-1:0] expected;
    logic [WORD_W-1:0] mask;
    int level;
    int address;
    int row;
    int col;
    logic [INDEX_W-1:0] index;

    // Look up the word being read
    level = level_of_address(read_addr);
    address = local_address(read_addr);
    row = address / words_per_row(level);
    col = (address % words_per_row(level)) * int'(CFLOW_WORD_PX);
    expected = '0;
    mask = '0;
    for (int pixel = 0; pixel < int'(CFLOW_WORD_PX); pixel++) begin
      index = pixel_index(row, col + pixel);
      if (flow_known[level-1][index]) begin
        expected[pixel*$bits(flow_t)+:$bits(flow_t)] = model_flow[level-1][index];
        mask[pixel*$bits(flow_t)+:$bits(flow_t)] = '1;
      end
    end
    expected_history[0] <= expected;
    mask_history[0] <= mask;
    for (int stage = 1; stage < 3; stage++) begin
      expected_history[stage] <= expected_history[stage-1];
      mask_history[stage] <= mask_history[stage-1];
    end

    // Compare the stored beat
    stored_mismatch <= 1'b0;
    if (rst_n && stored_valid) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        index = pixel_index(int'(stored_data.row), int'(stored_data.col) + lane);
        if (open_level != 2'd0 && grad_known[open_level-1][index] &&
            model_grad[open_level-1][index] != stored_data.g[lane]) begin
          stored_mismatch <= 1'b1;
          mismatch_row <= int'(stored_data.row);
          mismatch_col <= int'(stored_data.col) + lane;
        end
      end
    end

    // Apply the writes
    if (!rst_n) begin
      for (int level_index = 0; level_index < 2; level_index++) begin
        for (int pixel = 0; pixel < int'(L1_PIXELS); pixel++) begin
          flow_known[level_index][pixel] <= 1'b0;
          grad_known[level_index][pixel] <= 1'b0;
        end
      end
    end
    if (rst_n && sink_take && open_level != 2'd0) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        index = pixel_index(int'(sink_data.row), int'(sink_data.col) + lane);
        model_flow[open_level-1][index] <= sink_data.f[lane];
        flow_known[open_level-1][index] <= 1'b1;
        if (open_first) begin
          model_grad[open_level-1][index] <= sink_data.g[lane];
          grad_known[open_level-1][index] <= 1'b1;
        end
      end
    end
    if (rst_n && prior_take && prior_we) begin
      level = level_of_address(prior_addr);
      address = local_address(prior_addr);
      row = address / words_per_row(level);
      col = (address % words_per_row(level)) * int'(CFLOW_WORD_PX);
      for (int pixel = 0; pixel < int'(CFLOW_WORD_PX); pixel++) begin
        index = pixel_index(row, col + pixel);
        model_flow[level-1][index] <= flow_t'(prior_wdata >> (pixel * $bits(flow_t)));
        flow_known[level-1][index] <= 1'b1;
      end
    end
  end

  // Age the reads
  always @(posedge clk) begin
    if (!rst_n) begin
      read_history <= '0;
    end else begin
      read_history <= {read_history[1:0], read_take};
    end
  end

  // Check the clients' requests
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {read_valid, prior_valid, sink_valid, stored_valid, coarse_done}
  ))
  else $error("dof_tmem_coarse: unknown request, beat or done");

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid |-> !read_we && 32'(read_addr) < CFLOW_WORDS)
  else $error("dof_tmem_coarse: bad coarse read at %0d", read_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
                   prior_valid |-> prior_we && 32'(prior_addr) < CFLOW_WORDS)
  else $error("dof_tmem_coarse: bad prior write at %0d", prior_addr);

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   read_valid && !read_ready |=> read_valid && $stable(
      read_addr
  ))
  else $error("dof_tmem_coarse: coarse read withdrawn or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   prior_valid && !prior_ready |=> prior_valid && $stable(
      {prior_addr, prior_wdata}
  ))
  else $error("dof_tmem_coarse: prior write withdrawn or changed while waiting");

  // Check the read answers
  assert property (@(posedge clk) disable iff (!rst_n) read_rsp_valid == read_history[2])
  else
    $error(
        "dof_tmem_coarse: read answer not exactly %0d cycles after its request", CFLOW_READ_LATENCY
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_rsp_valid |->
                   (read_rsp_data & mask_history[2]) == (expected_history[2] & mask_history[2]))
  else
    $error(
        "dof_tmem_coarse: read answer %h, expected %h under mask %h",
        read_rsp_data,
        expected_history[2],
        mask_history[2]
    );

  assert property (@(posedge clk) disable iff (!rst_n) !prior_rsp_valid)
  else $error("dof_tmem_coarse: answer on the prior write port");

  // Check stage 7 beats and the pass completion
  assert property (@(posedge clk) disable iff (!rst_n)
                   sink_valid |-> coarse_open && !eop_taken &&
                   int'(sink_data.row) == sink_row && int'(sink_data.col) == sink_col &&
                   sink_data.eol == (sink_col + int'(LANES) == level_cols) &&
                   sink_data.eop == (sink_col + int'(LANES) == level_cols &&
                   sink_row + 1 == level_rows))
  else
    $error(
        "dof_tmem_coarse: stage 7 beat at row %0d column %0d, expected row %0d column %0d",
        sink_data.row,
        sink_data.col,
        sink_row,
        sink_col
    );

  assert property (@(posedge clk) disable iff (!rst_n) coarse_done |-> coarse_open && eop_taken)
  else $error("dof_tmem_coarse: coarse_done without a finished coarse pass");

  assert property (@(posedge clk) disable iff (!rst_n || abort) done_wait < DONE_WINDOW)
  else $error("dof_tmem_coarse: coarse_done missing %0d cycles after the last beat", done_wait);

  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !coarse_open || abort)
  else $error("dof_tmem_coarse: pass started before the coarse pass was written");

  // Check the stored gradient stream
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   stored_valid && !stored_ready |=> stored_valid && $stable(
      stored_data
  ))
  else $error("dof_tmem_coarse: stored beat withdrawn or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stored_valid |-> stored_open &&
                   int'(stored_data.row) == stored_row && int'(stored_data.col) == stored_col &&
                   stored_data.eol == (stored_col + int'(LANES) == level_cols) &&
                   stored_data.eop == (stored_col + int'(LANES) == level_cols &&
                   stored_row + 1 == level_rows) && stored_data.prop == '0)
  else
    $error(
        "dof_tmem_coarse: stored beat at row %0d column %0d, expected row %0d column %0d",
        stored_data.row,
        stored_data.col,
        stored_row,
        stored_col
    );

  assert property (@(posedge clk) disable iff (!rst_n) !stored_mismatch)
  else
    $error(
        "dof_tmem_coarse: stored gradient at row %0d column %0d differs from the one written",
        mismatch_row,
        mismatch_col
    );

  // Check the in-place rule
  // Stage 7 may write a row once stage 0 has read past it, or on the last row once stage 0 has
  // read the word. A pass that starts from zero or the propagation flow reads none of its array.
  assert property (@(posedge clk) disable iff (!rst_n)
                   sink_take && coarse_open && reads_in_place |->
                   read_seen && (int'(sink_data.row) + 1 < level_rows ?
                   highest_read >= (int'(sink_data.row) + 1) * words_per_row(
      int'(open_level)
  ) : highest_read >= int'(sink_data.row) * words_per_row(
      int'(open_level)
  ) + int'(sink_data.col) / 4))
  else
    $error(
        "dof_tmem_coarse: level %0d row %0d column %0d written with word %0d the highest read",
        open_level,
        sink_data.row,
        sink_data.col,
        highest_read
    );

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_take && coarse_open && write_seen &&
                   level_of_address(
      read_addr
  ) == int'(open_level) |-> local_address(
      read_addr
  ) > highest_write)
  else $error("dof_tmem_coarse: word %0d read after stage 7 wrote it", local_address(read_addr));

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_take && coarse_open && !reads_in_place |->
                   level_of_address(
      read_addr
  ) != int'(open_level))
  else
    $error(
        "dof_tmem_coarse: level %0d array read on a pass starting from source %0d",
        open_level,
        open_source
    );

  // Check the coarsest array's owner
  assert property (@(posedge clk) disable iff (!rst_n)
                   sink_take && levels > 2'd1 && open_level == coarsest |-> !loader_owns)
  else $error("dof_tmem_coarse: stage 7 wrote the coarsest array while the loader owns it");

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_take && levels > 2'd1 && level_of_address(
      read_addr
  ) == int'(coarsest) |-> !loader_owns)
  else $error("dof_tmem_coarse: coarsest array read while the loader owns it");

  // Cover the arbitration of the flow arrays and the stored stream
  cov_coarse_read_waits_sink :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready);

  cov_coarse_prior_write :
  cover property (@(posedge clk) disable iff (!rst_n) prior_valid && prior_ready);

  cov_coarse_stored_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stored_valid && !stored_ready);

endmodule
