// Read DMA realigner

module dof_rdma_align
  import dof_pkg::*;
  import dof_rdma_pkg::*;
#(
    parameter int unsigned DEPTH = BUFFER_DEPTH,
    localparam int unsigned BUFFER_ADDR_W = $clog2(DEPTH),
    localparam int unsigned FILL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Data buffer read port
    input  logic                     beat_written,
    output logic                     buffer_re,
    output logic [BUFFER_ADDR_W-1:0] buffer_raddr,
    input  logic [     AXI_DATA_W:0] buffer_rdata,

    // Row descriptors
    input  logic      row_valid,
    input  row_desc_t row_desc,
    output logic      row_pop,

    // Loader and check beats
    output logic     beat_valid,
    input  logic     beat_ready,
    output rd_beat_t beat_data,
    output logic     check_valid,
    input  logic     check_ready,
    output rd_beat_t check_data,

    output logic idle
);

  localparam int unsigned BEAT_BYTES = AXI_BEAT_BYTES;
  localparam int unsigned NBYTES_W = $bits(beat_data.nbytes);

  // Buffer read stage
  logic      [       FILL_W-1:0] fill;
  logic      [BUFFER_ADDR_W-1:0] read_pointer;
  logic                          input_valid;
  logic      [   AXI_DATA_W-1:0] input_data;
  logic                          input_err;

  // Current row
  logic                          cur_valid;
  logic                          cur_first;
  row_desc_t                     cur;
  logic      [   BEAT_BYTES-1:0] cur_last_mask;
  logic                          tail_pending;
  logic      [   AXI_DATA_W-1:0] hold_data;
  logic                          hold_err;

  // Step decisions
  logic                          align_ready;
  logic                          needs_output;
  logic                          last_input;
  logic                          step;
  logic                          consume_row;
  logic                          consume;
  logic                          tail_emit;
  logic                          emit;
  logic                          row_end;

  // Beat assembly
  logic      [   AXI_DATA_W-1:0] low_word;
  logic      [ 2*AXI_DATA_W-1:0] shifted;
  logic      [   BEAT_BYTES-1:0] byte_mask;
  rd_beat_t                      aligned;

  // Output split
  logic                          out_valid;
  logic                          out_ready;
  logic                          out_check;
  rd_beat_t                      out_data;

  assign input_data = buffer_rdata[AXI_DATA_W-1:0];
  assign input_err = buffer_rdata[AXI_DATA_W];

  // Decide the step
  // The first input beat of an unaligned row only fills the hold register. A row whose last
  // output beat needs no further input beat ends with a tail step that reads no input.
  assign needs_output = cur.offset == '0 || !cur_first;
  assign last_input = cur.in_beats_m1 == '0;
  assign step = input_valid && cur_valid && !tail_pending;
  assign consume_row = !abort && step && (!needs_output || align_ready);
  assign consume = abort ? input_valid : consume_row;
  assign tail_emit = !abort && tail_pending && align_ready;
  assign emit = (consume_row && needs_output) || tail_emit;
  assign row_end = (consume_row && last_input && !cur.extra_beat) || tail_emit;
  assign row_pop = row_valid && (abort || !cur_valid || row_end);

  // Read the buffer
  // Under abort every buffered beat and row is read and dropped.
  assign buffer_re = fill != '0 && (!input_valid || consume);
  assign buffer_raddr = read_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill         <= '0;
      read_pointer <= '0;
      input_valid  <= 1'b0;
    end else begin
      fill <= fill + FILL_W'(beat_written) - FILL_W'(buffer_re);
      if (buffer_re) begin
        read_pointer <= read_pointer + 1'b1;
      end
      input_valid <= buffer_re || (input_valid && !consume);
    end
  end

  // Track the current row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid    <= 1'b0;
      cur_first    <= 1'b0;
      tail_pending <= 1'b0;
    end else if (abort) begin
      cur_valid    <= 1'b0;
      cur_first    <= 1'b0;
      tail_pending <= 1'b0;
    end else begin
      if (row_pop) begin
        cur_valid <= 1'b1;
      end else if (row_end) begin
        cur_valid <= 1'b0;
      end
      if (row_pop) begin
        cur_first <= 1'b1;
      end else if (consume_row) begin
        cur_first <= 1'b0;
      end
      if (tail_emit) begin
        tail_pending <= 1'b0;
      end else if (consume_row && last_input && cur.extra_beat) begin
        tail_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_pop) begin
      cur <= row_desc;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        cur_last_mask[i] <= 4'(i) <= row_desc.last_bytes_m1;
      end
    end else if (consume_row) begin
      cur.in_beats_m1 <= cur.in_beats_m1 - 1'b1;
    end
    if (consume_row) begin
      hold_data <= input_data;
      hold_err  <= input_err;
    end
  end

  // Shift the beat pair
  // The tail step shifts in a stale input word, whose bytes all fall past nbytes and are masked.
  assign low_word  = cur.offset == '0 ? input_data : hold_data;
  assign shifted   = {input_data, low_word} >> {cur.offset, 3'b000};

  // Zero bytes past the row end
  assign byte_mask = row_end ? cur_last_mask : '1;

  // Assemble the output beat
  always_comb begin
    aligned.stream = cur.stream;
    aligned.tx = cur.tx;
    aligned.ty = cur.ty;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      aligned.data[8*i+:8] = byte_mask[i] ? shifted[8*i+:8] : 8'h00;
    end
    aligned.nbytes = row_end ? NBYTES_W'(cur.last_bytes_m1) + NBYTES_W'(1'b1) : NBYTES_W'(BEAT_BYTES);
    if (cur.offset == '0) begin
      aligned.err = input_err;
    end else begin
      aligned.err = hold_err || (!tail_pending && input_err);
    end
    aligned.row_last = row_end;
    aligned.cmd_last = row_end && cur.cmd_last;
  end

  // Register the output
  dof_skid #(
      .WIDTH($bits(rd_beat_t) + 1)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (align_ready),
      .in_data  ({cur.check, aligned}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_check, out_data})
  );

  // Send check beats apart
  // Beats leave in AXI order, so a stalled loader beat holds back the check beats behind it.
  // The check stream's sink never refuses a beat, so the reverse cannot happen.
  assign beat_valid = out_valid && !out_check;
  assign check_valid = out_valid && out_check;
  assign out_ready = out_check ? check_ready : beat_ready;
  assign beat_data = out_data;
  assign check_data = out_data;

  assign idle = fill == '0 && !input_valid && !cur_valid && !tail_pending && !out_valid;

endmodule
