// Record former, drain and check pipeline checker

module dof_out_chk
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic abort,
    input logic stats_en,
    input logic out_idle,

    // Pass and cascade output
    input logic       pass_start,
    input pass_kind_e pass_kind,
    input logic       sink_done,
    input logic       sor_valid,
    input logic       sor_ready,
    input sor_beat_t  sor_data,

    // Record array ports
    input logic                  former_valid,
    input logic                  former_ready,
    input logic                  former_we,
    input logic [REC_ADDR_W-1:0] former_addr,
    input logic                  drain_valid,
    input logic                  drain_ready,
    input logic                  drain_we,
    input logic [REC_ADDR_W-1:0] drain_addr,
    input logic                  drain_rsp_valid,

    // Row ownership
    input row_owner_e [TILE_H-1:0] owner,
    input logic                    done_valid,
    input logic       [ ROW_W-1:0] done_row,

    // Drain and write streams
    input logic       desc_valid,
    input logic       desc_ready,
    input tile_desc_t desc_data,
    input logic       cmd_valid,
    input logic       cmd_ready,
    input wr_cmd_t    cmd_data,
    input logic       beat_valid,
    input logic       beat_ready,
    input wr_beat_t   beat_data,

    // Check ring
    input logic                              fb_en,
    input logic                              prior_en,
    input logic       [DIM_W-1:0]            width,
    input logic       [DIM_W-1:0]            height,
    input logic                              check_begin,
    input logic                              check_end,
    input logic       [DIM_W-1:0]            need_row,
    input logic                              need_ready,
    input logic                              check_row_done,
    input logic       [DIM_W-1:0]            check_done_row,
    input logic       [LANES-1:0]            tap_read,
    input logic       [LANES-1:0][DIM_W-1:0] tap_x,
    input logic       [LANES-1:0][DIM_W-1:0] tap_y,
    input logic                              event_valid,
    input logic                              event_ready,
    input err_event_t                        event_data,

    // Check pipeline
    input logic             check_issue,
    input logic             check_pop,
    input logic             check_idle,
    input logic [DIM_W-1:0] tap_row,
    input logic             check_push,
    input logic             check_push_ready,
    input logic [LANES-1:0] check_written,
    input logic [LANES-1:0] check_failed,
    input logic             check_prior_rej,
    input logic [LANES-1:0] check_large,
    input logic [LANES-1:0] check_invalid,
    input logic [LANES-1:0] check_outside,
    input logic [LANES-1:0] check_inconsistent,

    // Pixel reports to the statistics
    input logic             beat_pixels,
    input logic [LANES-1:0] beat_unchecked
);

  localparam int unsigned ROW_WORDS = TILE_W / REC_WORD_PX;
  localparam int unsigned WORD_W = $clog2(ROW_WORDS);
  localparam int unsigned PASS_WORDS = REC_WORDS;

  logic pass_open;
  logic measure_open;
  int pass_words;
  logic tile_active;
  logic [TILE_H-1:0] returned;
  logic tile_incomplete;
  int drain_outstanding;
  logic job_last_seen;
  int command_beats[$];
  int command_halves[$];
  int burst_beats[$];
  int burst_halves[$];
  int beats_in_burst;
  logic [ROW_W-1:0] former_row;
  logic [ROW_W-1:0] drain_row;
  logic [WORD_W-1:0] drain_word;
  logic [COL_W-1:0] core_col_first;
  logic [COL_W-1:0] core_col_last;
  logic [ROW_W-1:0] core_row_first;
  logic [ROW_W-1:0] core_row_last;

  // Check ring state
  logic sample_prior;
  logic check_open;
  logic ready_seen;
  logic [DIM_W-1:0] ready_row;
  logic done_seen;
  logic [DIM_W-1:0] last_done_row;
  logic [DIM_W-1:0] tile_first_row;
  logic [DIM_W-1:0] tile_last_row;
  int check_in;
  int check_out;
  logic [LANES-1:0] consistent;
  logic [LANES-1:0] occluded;
  logic [LANES-1:0] unchecked;
  logic [LANES-1:0] read_error;
  logic [LANES-1:0] beat_written;
  record_t [LANES-1:0] beat_records;

  assign former_row = former_addr[REC_ADDR_W-1:WORD_W];
  assign drain_row = drain_addr[REC_ADDR_W-1:WORD_W];
  assign drain_word = drain_addr[WORD_W-1:0];
  assign tile_incomplete = tile_active && returned != '1;
  assign sample_prior = fb_en && prior_en;
  assign beat_written = {beat_data.strb[AXI_STRB_W-1], beat_data.strb[0]};
  assign beat_records = beat_data.data;

  // Track passes, rows and reads
  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      pass_open <= 1'b0;
      measure_open <= 1'b0;
      pass_words <= 0;
      tile_active <= 1'b0;
      returned <= '0;
      core_col_first <= '0;
      core_col_last <= '0;
      core_row_first <= '0;
      core_row_last <= '0;
      drain_outstanding <= 0;
      job_last_seen <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_open <= pass_kind != PASS_MEASURE;
        measure_open <= pass_kind == PASS_MEASURE;
        pass_words <= 0;
      end else if (former_valid && former_ready) begin
        pass_words <= pass_words + 1;
      end
      if (sink_done || abort) begin
        pass_open <= 1'b0;
      end
      if (abort) begin
        measure_open <= 1'b0;
      end

      if (desc_valid && desc_ready) begin
        tile_active <= 1'b1;
        returned <= '0;
        core_col_first <= (desc_data.col_first[0] > COL_W'(HALO)) ? desc_data.col_first[0] : COL_W'(HALO);
        core_col_last <= (desc_data.col_last[0] < COL_W'(HALO + CORE_W - 1)) ?
            desc_data.col_last[0] : COL_W'(HALO + CORE_W - 1);
        core_row_first <= (desc_data.row_first[0] > ROW_W'(HALO)) ? desc_data.row_first[0] : ROW_W'(HALO);
        core_row_last <= (desc_data.row_last[0] < ROW_W'(HALO + CORE_H - 1)) ?
            desc_data.row_last[0] : ROW_W'(HALO + CORE_H - 1);
      end else if (done_valid) begin
        returned[done_row] <= 1'b1;
      end
      if (abort) begin
        tile_active <= 1'b0;
      end

      drain_outstanding <= drain_outstanding + int'(drain_valid && drain_ready) -
          int'(drain_rsp_valid);

      if (cmd_valid && cmd_ready && cmd_data.job_last) begin
        job_last_seen <= 1'b1;
      end
    end
  end

  // Pair write commands with their beats
  always @(posedge clk) begin
    if (!rst_n || job_start || abort) begin
      command_beats.delete();
      command_halves.delete();
      burst_beats.delete();
      burst_halves.delete();
      beats_in_burst <= 0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        command_beats.push_back((int'(cmd_data.bytes) + 15) / 16);
        command_halves.push_back(int'(cmd_data.bytes % 16 != 0));
      end
      if (beat_valid && beat_ready) begin
        if (beat_data.last) begin
          burst_beats.push_back(beats_in_burst + 1);
          burst_halves.push_back(int'(beat_data.strb == 16'h00FF));
          beats_in_burst <= 0;
        end else begin
          beats_in_burst <= beats_in_burst + 1;
          if (beat_data.strb != '1) begin
            $error("dof_out: strobe %h before the last beat of a command", beat_data.strb);
          end
        end
      end
      if (command_beats.size() != 0 && burst_beats.size() != 0) begin
        if (command_beats[0] != burst_beats[0] || command_halves[0] != burst_halves[0]) begin
          $error("dof_out: command of %0d beats (half %0d) sent as %0d beats (half %0d)",
                 command_beats[0], command_halves[0], burst_beats[0], burst_halves[0]);
        end
        void'(command_beats.pop_front());
        void'(command_halves.pop_front());
        void'(burst_beats.pop_front());
        void'(burst_halves.pop_front());
      end
    end
  end

  // Follow the check of the drained tile
  // The tile's first and last frame rows come from its descriptor, like the core bounds above.
  always @(posedge clk) begin
    if (!rst_n || job_start || abort) begin
      check_open <= 1'b0;
      ready_seen <= 1'b0;
      ready_row <= '0;
      done_seen <= 1'b0;
      last_done_row <= '0;
      tile_first_row <= '0;
      tile_last_row <= '0;
      check_in <= 0;
      check_out <= 0;
    end else begin
      if (check_begin) begin
        check_open <= 1'b1;
        ready_seen <= 1'b0;
        done_seen <= 1'b0;
        check_in <= 0;
        check_out <= 0;
        tile_first_row <= DIM_W'(160 * int'(desc_data.ty)) - DIM_W'(HALO) + DIM_W'(
            (desc_data.row_first[0] > ROW_W'(HALO)) ? desc_data.row_first[0] : ROW_W'(HALO));
        tile_last_row <= DIM_W'(160 * int'(desc_data.ty)) - DIM_W'(HALO) + DIM_W'(
            (desc_data.row_last[0] < ROW_W'(HALO + CORE_H - 1)) ?
            desc_data.row_last[0] : ROW_W'(HALO + CORE_H - 1));
      end else begin
        if (need_ready && check_open && (!ready_seen || need_row > ready_row)) begin
          ready_seen <= 1'b1;
          ready_row  <= need_row;
        end
        if (check_row_done) begin
          done_seen <= 1'b1;
          last_done_row <= check_done_row;
        end
        check_in  <= check_in + int'(check_issue);
        check_out <= check_out + int'(check_pop);
      end
      if (check_end) begin
        check_open <= 1'b0;
      end
    end
  end

  // Check the ring's tile and row protocol
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_begin |-> sample_prior && desc_valid && desc_ready && !check_open)
  else $error("dof_out: check tile opened while another is open or without the check");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   |tap_read |-> sample_prior && check_open && ready_seen && tap_row <= ready_row)
  else $error("dof_out: tap read of row %0d before the ring acknowledged it", tap_row);

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   |tap_read |-> !done_seen || tap_row > last_done_row)
  else $error("dof_out: tap read of row %0d after its row_done", tap_row);

  for (genvar lane = 0; lane < int'(LANES); lane++) begin : g_tap_lane
    assert property (@(posedge clk) disable iff (!rst_n)
                     tap_read[lane] |-> tap_x[lane] < width && tap_y[lane] < height &&
                     tap_y[lane] + DIM_W'(HALO) >= tap_row && tap_y[lane] <= tap_row + DIM_W'(HALO))
    else
      $error(
          "dof_out: lane %0d tap (%0d, %0d) out of reach of row %0d",
          lane,
          tap_x[lane],
          tap_y[lane],
          tap_row
      );
  end

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_row_done |-> check_open && check_done_row ==
                   (done_seen ? last_done_row + DIM_W'(1) : tile_first_row))
  else $error("dof_out: row_done of row %0d out of order", check_done_row);

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   check_end |-> check_open && check_idle && done_seen &&
                   last_done_row == tile_last_row && check_in == check_out)
  else
    $error(
        "dof_out: tile end after %0d of %0d pairs, last row done %0d of %0d",
        check_out,
        check_in,
        last_done_row,
        tile_last_row
    );

  // Check the credits: the output buffer takes every pair the ring has answered
  assert property (@(posedge clk) disable iff (!rst_n) check_push |-> check_push_ready)
  else $error("dof_out: checked pair lost, output buffer full");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !sample_prior |-> !check_issue && !(|tap_read) && !check_begin && !event_valid)
  else $error("dof_out: check pipeline or ring used by a job without the check or the prior");

  // Check that a check job without a prior leaves every written pixel unchecked
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid && beat_pixels && !sample_prior |->
                   beat_unchecked == (fb_en ? beat_written : '0))
  else $error("dof_out: unchecked lanes %b of a beat that samples no prior", beat_unchecked);

  for (genvar lane = 0; lane < int'(LANES); lane++) begin : g_blind_lane
    assert property (@(posedge clk) disable iff (!rst_n)
                     beat_valid && beat_pixels && !sample_prior |->
                     !beat_records[lane].flags[FLAG_OCCLUDED])
    else $error("dof_out: lane %0d occluded in a job that samples no prior", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
                     beat_valid && beat_pixels && !prior_en |->
                     !beat_records[lane].flags[FLAG_PRIOR_REJ])
    else $error("dof_out: lane %0d flagged PRIOR_REJ in a job without a prior", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   event_valid |-> event_data.code == ERR_CHECK_READ)
  else $error("dof_out: check event with code %0d", event_data.code);

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ))
  else $error("dof_out: check event withdrawn or changed while stalled");

  // Sort the checked pixels by outcome, in table order
  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      read_error[lane] = check_push && check_written[lane] && !check_prior_rej &&
          check_failed[lane];
      unchecked[lane] = check_push && check_written[lane] && (check_prior_rej ||
          (!check_failed[lane] && (check_large[lane] || (!check_outside[lane] && check_invalid[lane]))));
      occluded[lane] = check_push && check_written[lane] && !check_prior_rej &&
          !check_failed[lane] && !check_large[lane] &&
          (check_outside[lane] || (!check_invalid[lane] && check_inconsistent[lane]));
      consistent[lane] = check_push && check_written[lane] && !check_prior_rej &&
          !check_failed[lane] && !check_large[lane] && !check_outside[lane] &&
          !check_invalid[lane] && !check_inconsistent[lane];
    end
  end

  // Cover each outcome of the check
  cov_out_fb_consistent :
  cover property (@(posedge clk) disable iff (!rst_n) |consistent);

  cov_out_fb_occluded_test :
  cover property (@(posedge clk) disable iff (!rst_n) |(occluded & ~check_outside));

  cov_out_fb_occluded_outside :
  cover property (@(posedge clk) disable iff (!rst_n) |(occluded & check_outside));

  cov_out_fb_unchecked_large :
  cover property (@(posedge clk) disable iff (!rst_n) |(unchecked & check_large));

  cov_out_fb_unchecked_conf0 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  |(unchecked & check_invalid & ~check_large) && !check_prior_rej);

  cov_out_fb_unchecked_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) |unchecked && check_prior_rej);

  cov_out_fb_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) |read_error);

  cov_out_fb_rejected_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
                  |(unchecked & check_failed) && check_prior_rej);

  cov_out_fb_no_prior :
  cover property (@(posedge clk) disable iff (!rst_n)
                  beat_valid && beat_ready && beat_pixels && fb_en && !prior_en && |beat_unchecked);

  // Check stream handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, beat_valid, former_valid, drain_valid, done_valid}
  ))
  else $error("dof_out: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ))
  else $error("dof_out: write command withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ))
  else $error("dof_out: write beat withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   sor_valid && !sor_ready |=> sor_valid && $stable(
      sor_data
  ))
  else $error("dof_out: cascade beat withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_data
  ))
  else $error("dof_out: drain descriptor withdrawn or changed while stalled");

  // Check write commands
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid |-> cmd_data.addr[3:0] == '0 && cmd_data.bytes[2:0] == '0 &&
                   cmd_data.bytes != '0)
  else $error("dof_out: command at %h of %0d bytes", cmd_data.addr, cmd_data.bytes);

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> !job_last_seen)
  else $error("dof_out: command after the job's last command");

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd_data.tx == STATS_TILE && cmd_data.ty == STATS_TILE |->
                   stats_en && cmd_data.job_last && cmd_data.bytes == 16'd128)
  else $error("dof_out: malformed statistics command");

  // Check pass completion
  assert property (@(posedge clk) disable iff (!rst_n) sink_done |-> pass_open && !abort)
  else $error("dof_out: sink_done with no pass running");

  assert property (@(posedge clk) disable iff (!rst_n) sink_done |-> pass_words == int'(PASS_WORDS))
  else $error("dof_out: pass done after %0d of %0d words", pass_words, PASS_WORDS);

  assert property (@(posedge clk) disable iff (!rst_n)
                   measure_open |-> !sor_valid && !sink_done && !former_valid)
  else $error("dof_out: beat, record or sink_done during a measurement pass");

  // Check record-row ownership
  assert property (@(posedge clk) disable iff (!rst_n)
                   former_valid |-> int'(former_addr) == pass_words && pass_open)
  else $error("dof_out: record word %0d written, expected word %0d", former_addr, pass_words);

  assert property (@(posedge clk) disable iff (!rst_n)
                   former_valid |-> former_we && owner[former_row] == ROW_OWN_SOLVER)
  else $error("dof_out: record row %0d written while not owned by the solver", former_row);

  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_valid |-> !drain_we && owner[drain_row] == ROW_OWN_DRAIN)
  else $error("dof_out: record row %0d drained while not owned by the drain", drain_row);

  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_valid |-> drain_row >= core_row_first && drain_row <= core_row_last &&
                   {drain_word, 3'b111} >= core_col_first && {drain_word, 3'b000} <= core_col_last)
  else
    $error(
        "dof_out: record row %0d word %0d read outside the in-frame core", drain_row, drain_word
    );

  assert property (@(posedge clk) disable iff (!rst_n) drain_rsp_valid |-> drain_outstanding > 0)
  else $error("dof_out: drain answer with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
                   done_valid |-> owner[done_row] == ROW_OWN_DRAIN && tile_active &&
                   !returned[done_row])
  else $error("dof_out: row %0d returned twice or while not owned by the drain", done_row);

  // Check that every row of a tile is returned once before the next tile
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready |-> !tile_incomplete)
  else $error("dof_out: tile taken before every row of the previous tile was returned");

  assert property (@(posedge clk) disable iff (!rst_n || abort) out_idle |-> !tile_incomplete)
  else $error("dof_out: idle with rows not returned");

  assert property (@(posedge clk) disable iff (!rst_n)
                   out_idle |-> !cmd_valid && !beat_valid && !former_valid && !drain_valid &&
                   drain_outstanding == 0)
  else $error("dof_out: idle with work in flight");

  // Cover the drain and the record former sharing the record array
  // The array serves one client a cycle, so both requests pending in one cycle is the overlap.
  cov_out_drain_during_former :
  cover property (@(posedge clk) disable iff (!rst_n) drain_valid && former_valid);

endmodule
