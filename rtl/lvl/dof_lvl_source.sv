// Initial state and propagation flow sources of a pass

module dof_lvl_source
  import dof_pkg::*;
#(
    parameter int unsigned WORD_SLOTS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    abort,
    input logic                    start,
    input flow_src_e               source,
    input logic       [       1:0] level,
    input logic                    warp,
    input row_owner_e [TILE_H-1:0] owner,

           dof_mem_port_if.client rec_source,
           dof_mem_port_if.client coarse_rd,
           dof_stream_if.src      flow,
           dof_stream_if.src      prop,
    output logic                  idle
);

  localparam int unsigned PAIRS = TILE_W / LANES;
  localparam int unsigned WORD_PAIRS = REC_WORD_PX / LANES;
  localparam int unsigned ROW_WORDS = TILE_W / REC_WORD_PX;
  localparam int unsigned WORD_W = $clog2(ROW_WORDS);
  localparam int unsigned LANE_W = $clog2(WORD_PAIRS);
  localparam int unsigned INDEX_W = (REC_ADDR_W > CFLOW_ADDR_W) ? REC_ADDR_W : CFLOW_ADDR_W;
  localparam int unsigned FLOW_WORD_W = REC_WORD_PX * $bits(flow_t);
  localparam int unsigned CFLOW_WORD_W = CFLOW_WORD_PX * $bits(flow_t);
  localparam int unsigned SLOT_W = $clog2(WORD_SLOTS + 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_H - 1);
  localparam logic [COL_W-1:0] LAST_PAIR = COL_W'(PAIRS - 1);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ROW_WORDS - 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(WORD_PAIRS - 1);
  localparam logic [LANE_W-1:0] LAST_COARSE_LANE = LANE_W'(CFLOW_WORD_PX / LANES - 1);

  // Beat side
  logic                                  streaming;
  logic                                  from_array;
  logic                                  from_record;
  logic       [               ROW_W-1:0] beat_row;
  logic       [               COL_W-1:0] beat_pair;
  logic       [               ROW_W-1:0] level_last_row;
  logic       [               COL_W-1:0] level_last_pair;
  logic       [              LANE_W-1:0] word_lane;
  logic       [              LANE_W-1:0] last_lane;
  logic                                  beat_available;
  logic                                  beat_load;
  logic                                  beat_eol;
  logic                                  beat_eop;
  logic                                  flow_valid;
  flow_beat_t                            flow_data;

  // Read side
  // The L0 record array holds eight pixels a word, the coarse flow arrays four. Both are read in
  // raster order from the level's first word.
  logic                                  reading;
  logic       [               ROW_W-1:0] read_row;
  logic       [              WORD_W-1:0] last_word;
  logic       [             INDEX_W-1:0] first_index;
  logic                                  read_enable;
  logic       [              SLOT_W-1:0] reserved;
  logic       [              SLOT_W-1:0] outstanding;
  logic                                  request_valid;
  logic       [             INDEX_W-1:0] request_addr;
  logic                                  request_ready;
  logic                                  request_space;
  logic                                  request_load;
  logic                                  request_drop;
  logic                                  request_accept;
  logic                                  row_usable;
  logic                                  response_valid;

  // Word buffer
  logic       [         FLOW_WORD_W-1:0] response_word;
  logic                                  word_in_ready;
  logic                                  word_valid;
  logic                                  word_pop;
  logic       [         FLOW_WORD_W-1:0] word_data;
  flow_t      [         REC_WORD_PX-1:0] word_flow;
  logic       [$clog2(WORD_SLOTS+1)-1:0] word_count;

  // Upsampler and the shared coarse port
  logic                                  prop_reads;
  logic                                  up_start;
  logic                                  up_req_valid;
  logic       [        CFLOW_ADDR_W-1:0] up_req_addr;
  logic                                  up_rsp_valid;
  logic                                  up_idle;

  // Size the pass
  assign level_last_row = LAST_ROW >> level;
  assign level_last_pair = LAST_PAIR >> level;
  assign beat_eol = beat_pair == level_last_pair;
  assign beat_eop = beat_eol && beat_row == level_last_row;

  // Pick the next beat
  assign beat_available = streaming && (!from_array || word_valid);
  assign beat_load = beat_available && (!flow_valid || flow.ready) && !abort;
  assign word_pop = (beat_load && from_array && word_lane == last_lane) || (!streaming && word_valid);
  assign word_flow = word_data;

  // Request a word while a slot is free and, on L0, the row belongs to the solver
  assign request_ready = from_record ? rec_source.req_ready : coarse_rd.req_ready;
  assign row_usable = !from_record || owner[read_row] == ROW_OWN_SOLVER;
  assign request_space = reserved < SLOT_W'(WORD_SLOTS) && row_usable;
  assign read_enable = source == SRC_PRIOR || source == SRC_ARRAY;
  assign first_index = (level == 2'd2) ? INDEX_W'(CFLOW_L2_BASE) : '0;

  dof_lvl_raster_walk #(
      .ADDR_W(INDEX_W),
      .WORD_W(WORD_W)
  ) u_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (start),
      .enable    (read_enable),
      .first_addr(first_index),
      .last_word (last_word),
      .last_row  (level_last_row),
      .space     (request_space),
      .active    (reading),
      .row       (read_row),
      .req_valid (request_valid),
      .req_ready (request_ready),
      .req_addr  (request_addr),
      .req_load  (request_load),
      .req_accept(request_accept),
      .req_drop  (request_drop)
  );

  assign response_valid = from_record ? rec_source.rsp_valid : coarse_rd.rsp_valid && !prop_reads;

  // Walk the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming <= 1'b0;
      from_array <= 1'b0;
      from_record <= 1'b0;
      prop_reads <= 1'b0;
      beat_row <= '0;
      beat_pair <= '0;
      word_lane <= '0;
      last_lane <= LAST_LANE;
      flow_valid <= 1'b0;
      flow_data <= '0;
      last_word <= LAST_WORD;
      reserved <= '0;
      outstanding <= '0;
    end else begin
      // Set up the pass
      // The first pass of a level below the coarsest sends no beats, because its state comes
      // with the gradient words.
      if (start) begin
        streaming <= source != SRC_UPSAMPLE;
        from_array <= source == SRC_PRIOR || source == SRC_ARRAY;
        from_record <= level == 2'd0;
        prop_reads <= warp;
        beat_row <= '0;
        beat_pair <= '0;
        word_lane <= '0;
        last_lane <= (level == 2'd0) ? LAST_LANE : LAST_COARSE_LANE;
        last_word <= (level == 2'd2) ? LAST_WORD >> 1 : LAST_WORD;
      end

      // Emit a beat
      if (flow.ready) begin
        flow_valid <= 1'b0;
      end
      if (beat_load) begin
        flow_valid <= 1'b1;
        flow_data.row <= beat_row;
        flow_data.col <= beat_pair << 1;
        flow_data.eol <= beat_eol;
        flow_data.eop <= beat_eop;
        for (int lane = 0; lane < int'(LANES); lane++) begin
          flow_data.f[lane] <= from_array ? word_flow[LANES*int'(word_lane)+lane] : '0;
        end
        word_lane <= (word_lane == last_lane) ? '0 : word_lane + LANE_W'(1);
        if (beat_eol) begin
          beat_pair <= '0;
          beat_row  <= beat_row + ROW_W'(1);
        end else begin
          beat_pair <= beat_pair + COL_W'(1);
        end
        if (beat_eop) begin
          streaming <= 1'b0;
        end
      end

      // Count slots and reads in flight
      reserved <= reserved + SLOT_W'(request_load) - SLOT_W'(word_pop) - SLOT_W'(request_drop);
      outstanding <= outstanding + SLOT_W'(request_accept) - SLOT_W'(response_valid);

      // Drop the pass on abort
      if (abort) begin
        streaming  <= 1'b0;
        flow_valid <= 1'b0;
      end
    end
  end

  // Keep the flow fields of each answered word
  always_comb begin
    response_word = '0;
    if (from_record) begin
      for (int pixel = 0; pixel < int'(REC_WORD_PX); pixel++) begin
        response_word[$bits(flow_t)*pixel+:$bits(flow_t)] =
            rec_source.rsp_rdata[REC_W*pixel+:$bits(flow_t)];
      end
    end else begin
      response_word[CFLOW_WORD_W-1:0] = coarse_rd.rsp_rdata;
    end
  end

  dof_fifo #(
      .WIDTH(FLOW_WORD_W),
      .DEPTH(WORD_SLOTS)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (response_valid),
      .in_ready (word_in_ready),
      .in_data  (response_word),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_data),
      .count    (word_count)
  );

  // Upsample the coarser level on passes that warp
  assign up_start = start && warp;
  assign up_rsp_valid = coarse_rd.rsp_valid && prop_reads;

  dof_lvl_upsample u_upsample (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .start    (up_start),
      .level    (level),
      .req_valid(up_req_valid),
      .req_ready(coarse_rd.req_ready),
      .req_addr (up_req_addr),
      .rsp_valid(up_rsp_valid),
      .rsp_rdata(coarse_rd.rsp_rdata),
      .prop     (prop),
      .idle     (up_idle)
  );

  // Share the coarse port
  // A pass uses it for the state or for the upsampler, never for both.
  assign rec_source.req_valid = request_valid && from_record;
  assign rec_source.req_we = 1'b0;
  assign rec_source.req_addr = REC_ADDR_W'(request_addr);
  assign rec_source.req_wdata = '0;

  assign coarse_rd.req_valid = up_req_valid || (request_valid && !from_record);
  assign coarse_rd.req_we = 1'b0;
  assign coarse_rd.req_addr = up_req_valid ? up_req_addr : CFLOW_ADDR_W'(request_addr);
  assign coarse_rd.req_wdata = '0;

  assign flow.valid = flow_valid;
  assign flow.data = flow_data;

  assign idle = !streaming && !flow_valid && !reading && !request_valid && outstanding == '0 &&
      !word_valid && up_idle;

`ifndef SYNTHESIS
  // Check the word buffer
  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> word_in_ready)
  else $error("dof_lvl_source: read answer with no free slot");

  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> outstanding != '0)
  else $error("dof_lvl_source: read answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) reserved >= SLOT_W'(word_count))
  else $error("dof_lvl_source: %0d words held for %0d reserved", word_count, reserved);

  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle)
  else $error("dof_lvl_source: pass started while the previous one streams");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(up_req_valid && request_valid && !from_record))
  else $error("dof_lvl_source: state and upsampler read the coarse arrays in one pass");

  assert property (@(posedge clk) disable iff (!rst_n)
                   start && warp |-> level < 2'd2 &&
                   (source == SRC_UPSAMPLE || (level == 2'd0 && source == SRC_ARRAY)))
  else $error("dof_lvl_source: warp pass at level %0d from source %0d", level, source);
`endif

endmodule
