// Tile sequencer and read command issue

module dof_tile_seq
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic                  abort,
    input logic [     TAG_W-1:0] tag,
    input logic [AXI_ADDR_W-1:0] prev_base,
    input logic [AXI_ADDR_W-1:0] cur_base,
    input logic [AXI_ADDR_W-1:0] next_base,
    input logic [AXI_ADDR_W-1:0] mask_base,
    input logic [AXI_ADDR_W-1:0] prior_base,
    input logic                  mask_en,
    input logic                  prior_load,
    input logic [           1:0] prior_shift,
    input logic                  prior_owned,
    input logic                  planes_ok,
    input logic [     DIM_W-1:0] width,
    input logic [     DIM_W-1:0] height,
    input logic                  depth12,
    input logic [  STRIDE_W-1:0] frame_stride,
    input logic [  STRIDE_W-1:0] mask_stride,
    input logic [  STRIDE_W-1:0] flow_stride,

    dof_stream_if.src rd_cmd,
    dof_bank_if.loader bank,
    dof_stream_if.src tile_event,
    input row_owner_e [TILE_H-1:0] row_owner,

    // Loading tile, to the writers
    output logic             tile_begin,
    output logic             tile_bank,
    output logic             tile_left_pad,
    output logic [COL_W-1:0] tile_col_last,
    input  logic             frames_done,
    input  logic             prior_done,
    input  logic             tile_err,

    output logic busy
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_BANK,
    S_GEOM,
    S_MUL,
    S_ADDR,
    S_ISSUE,
    S_LOAD
  } state_e;

  localparam int unsigned GEOM_CYCLES = 4;
  localparam int unsigned MUL_CYCLES = DIM_W;
  localparam int unsigned ADDR_CYCLES = 3;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned PROD_W = DIM_W + STRIDE_W;
  localparam int unsigned PLANES = 4;
  localparam int unsigned PARTS = 3;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_H - 1);

  state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic step_last;

  logic [TILE_X_W-1:0] tx_q;
  logic [TILE_Y_W-1:0] ty_q;
  logic [DIM_W-1:0] core_x_q;
  logic [DIM_W-1:0] core_y_q;
  logic last_col;
  logic last_row;
  logic bank_sel_q;
  logic bank_free;
  bank_owner_e [1:0] bank_owner;

  logic [LEVELS-1:0][COL_W-1:0] col_first;
  logic [LEVELS-1:0][COL_W-1:0] col_last;
  logic [LEVELS-1:0][ROW_W-1:0] row_first;
  logic [LEVELS-1:0][ROW_W-1:0] row_last;
  logic [LEVELS-1:0][COUNT_W-1:0] core_count;
  logic [DIM_W-1:0] frame_x;
  logic [DIM_W-1:0] frame_y;
  logic [COL_W:0] columns;
  logic [ROW_W:0] rows;
  logic [ROW_W:0] rows_below;

  logic [DIM_W-1:0] mul_y_q;
  logic [DIM_W-1:0] mul_n_q;
  logic mul_y_bit;
  logic mul_n_bit;
  logic [PROD_W-1:0] frame_y_prod_q;
  logic [PROD_W-1:0] frame_n_prod_q;
  logic [PROD_W-1:0] mask_y_prod_q;
  logic [PROD_W-1:0] mask_n_prod_q;
  logic [PROD_W-1:0] flow_y_prod_q;

  logic [AXI_ADDR_W-1:0] frame_offset_q;
  logic [AXI_ADDR_W-1:0] mask_offset_q;
  logic [AXI_ADDR_W-1:0] prior_offset_q;
  logic [PLANES-1:0][AXI_ADDR_W-1:0] first_addr_q;
  logic [PLANES-1:0][AXI_ADDR_W-1:0] last_addr_q;
  logic [AXI_ADDR_W-1:0] prior_addr_q;

  logic [2:0] plane_q;
  logic [1:0] part_q;
  logic [ROW_W-1:0] prior_row_q;
  logic issue_prior;
  logic prior_pick;
  logic prior_gate;
  logic prior_advance;
  logic cmd_free;
  logic [ROW_W:0] part_rows;
  logic [15:0] frame_row_bytes;
  logic [15:0] mask_row_bytes;
  logic [15:0] prior_row_bytes;
  rd_cmd_t cmd;
  logic cmd_load;
  logic issue_done;
  logic offer;

  // Compute the window geometry
  dof_tile_geom u_geom (
      .clk       (clk),
      .width     (width),
      .height    (height),
      .core_x    (core_x_q),
      .core_y    (core_y_q),
      .first_col (tx_q == '0),
      .first_row (ty_q == '0),
      .col_first (col_first),
      .col_last  (col_last),
      .row_first (row_first),
      .row_last  (row_last),
      .core_count(core_count),
      .frame_x   (frame_x),
      .frame_y   (frame_y),
      .columns   (columns),
      .rows      (rows),
      .rows_below(rows_below)
  );

  assign last_col = (DIM_W + 1)'(core_x_q) + (DIM_W + 1)'(CORE_W) >= (DIM_W + 1)'(width);
  assign last_row = (DIM_W + 1)'(core_y_q) + (DIM_W + 1)'(CORE_H) >= (DIM_W + 1)'(height);

  // Find a free bank
  // A bank is free when the solver has returned it and it is not waiting in the offer register.
  assign bank_free = bank_owner[bank_sel_q] == BANK_OWN_LOADER &&
      !(bank.valid && bank.desc.bank == bank_sel_q);

  // Step the tile states
  always_comb begin
    unique case (state_q)
      S_GEOM:  step_last = step_q == STEP_W'(GEOM_CYCLES - 1);
      S_MUL:   step_last = step_q == STEP_W'(MUL_CYCLES - 1);
      S_ADDR:  step_last = step_q == STEP_W'(ADDR_CYCLES - 1);
      default: step_last = 1'b0;
    endcase
  end

  assign offer = state_q == S_LOAD && frames_done && prior_done && planes_ok && !bank.valid &&
      !(tile_err && tile_event.valid);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state_q <= S_IDLE;
      step_q  <= '0;
    end else begin
      step_q <= step_last ? '0 : step_q + STEP_W'(1);
      unique case (state_q)
        S_IDLE: begin
          step_q <= '0;
          if (start) begin
            state_q <= S_BANK;
          end
        end
        S_BANK: begin
          step_q <= '0;
          if (bank_free) begin
            state_q <= S_GEOM;
          end
        end
        S_GEOM: begin
          if (step_last) begin
            state_q <= S_MUL;
          end
        end
        S_MUL: begin
          if (step_last) begin
            state_q <= S_ADDR;
          end
        end
        S_ADDR: begin
          if (step_last) begin
            state_q <= S_ISSUE;
          end
        end
        S_ISSUE: begin
          if (issue_done) begin
            state_q <= S_LOAD;
          end
        end
        S_LOAD: begin
          if (offer) begin
            state_q <= (last_col && last_row) ? S_IDLE : S_BANK;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign tile_begin = state_q == S_BANK && bank_free;

  // Walk the tiles in raster order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_q <= '0;
      ty_q <= '0;
      core_x_q <= '0;
      core_y_q <= '0;
      bank_sel_q <= 1'b0;
    end else if (state_q == S_IDLE && start) begin
      tx_q <= '0;
      ty_q <= '0;
      core_x_q <= '0;
      core_y_q <= '0;
      bank_sel_q <= 1'b0;
    end else if (offer) begin
      bank_sel_q <= !bank_sel_q;
      if (last_col) begin
        tx_q <= '0;
        core_x_q <= '0;
        ty_q <= ty_q + TILE_Y_W'(1);
        core_y_q <= core_y_q + DIM_W'(CORE_H);
      end else begin
        tx_q <= tx_q + TILE_X_W'(1);
        core_x_q <= core_x_q + DIM_W'(CORE_W);
      end
    end
  end

  assign tile_bank = bank_sel_q;
  assign tile_left_pad = tx_q == '0;
  assign tile_col_last = col_last[0];

  // Multiply the first row and the row span by the strides
  // Shift-add over the bits of the row numbers keeps every stage to one add, and a tile's setup
  // is far shorter than its load.
  assign mul_y_bit = mul_y_q[DIM_W-1-32'(step_q)];
  assign mul_n_bit = mul_n_q[DIM_W-1-32'(step_q)];

  always_ff @(posedge clk) begin
    if (state_q == S_GEOM && step_last) begin
      mul_y_q <= frame_y;
      mul_n_q <= DIM_W'(rows) - DIM_W'(1);
      frame_y_prod_q <= '0;
      frame_n_prod_q <= '0;
      mask_y_prod_q <= '0;
      mask_n_prod_q <= '0;
      flow_y_prod_q <= '0;
    end else if (state_q == S_MUL) begin
      frame_y_prod_q <= (frame_y_prod_q << 1) + (mul_y_bit ? PROD_W'(frame_stride) : '0);
      frame_n_prod_q <= (frame_n_prod_q << 1) + (mul_n_bit ? PROD_W'(frame_stride) : '0);
      mask_y_prod_q  <= (mask_y_prod_q << 1) + (mul_y_bit ? PROD_W'(mask_stride) : '0);
      mask_n_prod_q  <= (mask_n_prod_q << 1) + (mul_n_bit ? PROD_W'(mask_stride) : '0);
      flow_y_prod_q  <= (flow_y_prod_q << 1) + (mul_y_bit ? PROD_W'(flow_stride) : '0);
    end
  end

  // Form the row addresses
  always_ff @(posedge clk) begin
    if (state_q == S_ADDR) begin
      unique case (step_q)
        STEP_W'(0): begin
          frame_offset_q <= AXI_ADDR_W'(frame_y_prod_q) +
              (AXI_ADDR_W'(frame_x) << (depth12 ? 1 : 0));
          mask_offset_q <= AXI_ADDR_W'(mask_y_prod_q) + AXI_ADDR_W'(frame_x >> 3);
          prior_offset_q <= AXI_ADDR_W'(flow_y_prod_q) + (AXI_ADDR_W'(frame_x) << 3);
        end
        STEP_W'(1): begin
          first_addr_q[STREAM_PREV] <= prev_base + frame_offset_q;
          first_addr_q[STREAM_CUR]  <= cur_base + frame_offset_q;
          first_addr_q[STREAM_NEXT] <= next_base + frame_offset_q;
          first_addr_q[STREAM_MASK] <= mask_base + mask_offset_q;
        end
        default: begin
          last_addr_q[STREAM_PREV] <= first_addr_q[STREAM_PREV] + AXI_ADDR_W'(frame_n_prod_q);
          last_addr_q[STREAM_CUR]  <= first_addr_q[STREAM_CUR] + AXI_ADDR_W'(frame_n_prod_q);
          last_addr_q[STREAM_NEXT] <= first_addr_q[STREAM_NEXT] + AXI_ADDR_W'(frame_n_prod_q);
          last_addr_q[STREAM_MASK] <= first_addr_q[STREAM_MASK] + AXI_ADDR_W'(mask_n_prod_q);
        end
      endcase
    end
  end

  // Pick the part of the current plane
  // A plane is read as the top replicated rows, the in-frame rows and the bottom replicated
  // rows. Replicated rows re-read the edge row with stride 0.
  assign frame_row_bytes = 16'(columns) << (depth12 ? 1 : 0);
  assign mask_row_bytes  = 16'(({7'd0, columns} + 16'd7) >> 3);
  assign prior_row_bytes = 16'(columns) << 3;

  always_comb begin
    unique case (part_q)
      2'd0: part_rows = (ROW_W + 1)'(row_first[0]);
      2'd1: part_rows = rows;
      default: part_rows = rows_below;
    endcase
  end

  assign issue_prior = plane_q == STREAM_PRIOR;
  assign cmd_free = !rd_cmd.valid || rd_cmd.ready;

  always_comb begin
    cmd = '0;
    cmd.tx = tx_q;
    cmd.ty = ty_q;
    if (issue_prior) begin
      cmd.stream = STREAM_PRIOR;
      cmd.base = prior_addr_q;
      cmd.row_bytes = prior_row_bytes;
      cmd.rows = (ROW_W + 1)'(1);
      cmd.stride = '0;
    end else begin
      cmd.stream = stream_e'(plane_q);
      cmd.base = (part_q == 2'd2) ? last_addr_q[plane_q[1:0]] : first_addr_q[plane_q[1:0]];
      cmd.row_bytes = (plane_q == STREAM_MASK) ? mask_row_bytes : frame_row_bytes;
      cmd.rows = part_rows;
      cmd.stride = '0;
      if (part_q == 2'd1) begin
        cmd.stride = (STRIDE_W + 2)'((plane_q == STREAM_MASK) ? mask_stride : frame_stride);
      end
    end
  end

  // Pick the prior rows
  // Multi-level jobs read every 2^c-th padded row into the coarsest flow array, which they may
  // write only while they own it; one-level jobs read every row into rows of the record array.
  assign prior_pick = (prior_row_q & ((ROW_W'(1) << prior_shift) - ROW_W'(1))) == '0;
  assign prior_gate = (prior_shift == '0) ? row_owner[prior_row_q] == ROW_OWN_LOADER : prior_owned;

  assign cmd_load = state_q == S_ISSUE && !issue_done && cmd_free &&
      (issue_prior ? prior_pick && prior_gate : part_rows != '0);
  assign prior_advance = cmd_load || !prior_pick;

  // Walk the planes and rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_q <= STREAM_PREV;
      part_q <= '0;
      prior_row_q <= '0;
      issue_done <= 1'b0;
    end else if (state_q == S_ADDR) begin
      plane_q <= mask_en ? STREAM_MASK : STREAM_PREV;
      part_q <= '0;
      prior_row_q <= '0;
      prior_addr_q <= prior_base + prior_offset_q;
      issue_done <= 1'b0;
    end else if (state_q == S_ISSUE && !issue_done && cmd_free) begin
      if (issue_prior) begin
        if (prior_advance) begin
          prior_row_q <= prior_row_q + ROW_W'(1);
          if (prior_row_q >= row_first[0] && prior_row_q < row_last[0]) begin
            prior_addr_q <= prior_addr_q + AXI_ADDR_W'(flow_stride);
          end
          issue_done <= prior_row_q == LAST_ROW;
        end
      end else begin
        part_q <= (part_q == 2'(PARTS - 1)) ? '0 : part_q + 2'd1;
        if (part_q == 2'(PARTS - 1)) begin
          unique case (plane_q)
            STREAM_MASK: plane_q <= STREAM_PREV;
            STREAM_PREV, STREAM_CUR: plane_q <= plane_q + 3'd1;
            default: begin
              if (prior_load) begin
                plane_q <= STREAM_PRIOR;
              end else begin
                issue_done <= 1'b1;
              end
            end
          endcase
        end
      end
    end
  end

  // Present the command
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_cmd.valid <= 1'b0;
    end else if (cmd_free) begin
      rd_cmd.valid <= cmd_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      rd_cmd.data <= cmd;
    end
  end

  // Track bank owners
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_owner <= {BANK_OWN_LOADER, BANK_OWN_LOADER};
    end else if (state_q == S_IDLE && start) begin
      bank_owner <= {BANK_OWN_LOADER, BANK_OWN_LOADER};
    end else begin
      if (bank.valid && bank.ready) begin
        bank_owner[bank.desc.bank] <= BANK_OWN_SOLVER;
      end
      if (bank.release_valid) begin
        bank_owner[bank.release_bank] <= BANK_OWN_LOADER;
      end
    end
  end

  // Offer the loaded bank
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      bank.valid <= 1'b0;
    end else if (offer) begin
      bank.valid <= 1'b1;
    end else if (bank.ready) begin
      bank.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      bank.desc <= '{
          tag: tag,
          tx: tx_q,
          ty: ty_q,
          first_tile: tx_q == '0 && ty_q == '0,
          last_tile: last_col && last_row,
          bank: bank_sel_q,
          col_first: col_first,
          col_last: col_last,
          row_first: row_first,
          row_last: row_last,
          core_count: core_count,
          read_err: tile_err,
          diverged: 1'b0,
          prior_rej: 1'b0,
          pass_limit: 1'b0
      };
    end
  end

  // Report a read error of the tile
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      tile_event.valid <= 1'b0;
    end else if (offer && tile_err) begin
      tile_event.valid <= 1'b1;
    end else if (tile_event.ready) begin
      tile_event.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer && tile_err) begin
      tile_event.data <= '{code: ERR_READ, tx: tx_q, ty: ty_q};
    end
  end

  assign busy = state_q != S_IDLE || rd_cmd.valid || bank.valid || tile_event.valid;

endmodule
