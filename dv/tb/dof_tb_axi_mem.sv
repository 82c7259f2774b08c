// AXI4 memory model

module dof_tb_axi_mem
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,

    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp
);

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned INDEX_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned REPORT_LIMIT = 10;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    longint unsigned       due;
    int unsigned           number;
  } burst_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  // Contents and written-byte map, one entry per 16-byte beat
  logic [AXI_DATA_W-1:0] memory[index_t];
  logic [AXI_STRB_W-1:0] written[index_t];

  // Settings
  int unsigned read_latency_max = 200;
  int unsigned write_latency_max = 200;
  int unsigned arready_pct = 100;
  int unsigned rvalid_pct = 100;
  int unsigned awready_pct = 100;
  int unsigned wready_pct = 100;
  int unsigned bvalid_pct = 100;
  int unsigned random_state = 32'h1234_5678;
  bit other_ids = 1'b0;

  // Error injection and held responses
  logic [1:0] read_error_by_number[int unsigned];
  typedef struct {
    logic [1:0]  resp;
    int unsigned reads;
    int unsigned skip;
  } failed_word_t;
  failed_word_t read_error_words[index_t];
  logic [AXI_ADDR_W-1:0] read_error_addresses[$];
  logic [AXI_ADDR_W-1:0] read_error_covers[$];
  logic [1:0] read_error_cover_resps[$];
  int unsigned read_error_cover_skips[$];
  logic [1:0] write_error_by_number[int unsigned];
  logic [AXI_ADDR_W-1:0] write_error_covers[$];
  logic [1:0] write_error_cover_resps[$];
  bit write_hold_by_number[int unsigned];

  // Region whose completing write burst has its response held
  bit fill_armed;
  logic [AXI_ADDR_W-1:0] fill_base;
  logic [AXI_ADDR_W-1:0] fill_stride;
  int unsigned fill_rows;
  int unsigned fill_row_bytes;
  longint unsigned fill_total;
  longint unsigned fill_count;

  // Transactions in flight
  burst_t read_queue[$];
  burst_t write_address_queue[$];
  beat_t write_beat_queue[$];
  burst_t response_queue[$];
  int unsigned read_beat;
  int unsigned write_beat;

  // Counters
  longint unsigned cycle;
  int unsigned read_bursts;
  int unsigned write_bursts;
  longint unsigned read_beats;
  longint unsigned write_beats;
  int unsigned read_outstanding;
  int unsigned write_outstanding;
  int unsigned read_outstanding_peak;
  int unsigned write_outstanding_peak;
  bit response_held;
  logic [1:0] beat_resp;

  // Traffic meter
  // Bytes are counted as beats times 16 on both channels, the load the port carries. The bytes
  // that write strobes enable are counted apart.
  longint unsigned write_strobe_bytes;
  longint unsigned last_response;
  bit meter_open;
  bit meter_started;
  longint unsigned meter_first;
  longint unsigned meter_read_beats;
  longint unsigned meter_write_beats;
  longint unsigned meter_strobe_bytes;
  int unsigned meter_read_bursts;
  int unsigned meter_write_bursts;

  initial begin
    read_beat = 0;
    write_beat = 0;
    cycle = 0;
    read_bursts = 0;
    write_bursts = 0;
    read_beats = 0;
    write_beats = 0;
    read_outstanding = 0;
    write_outstanding = 0;
    read_outstanding_peak = 0;
    write_outstanding_peak = 0;
    fill_armed = 1'b0;
    fill_count = 0;
    fill_total = 0;
    write_strobe_bytes = 0;
    last_response = 0;
    meter_open = 1'b0;
    meter_started = 1'b0;
    meter_first = 0;
  end

  logic arready_q;
  logic rvalid_q;
  logic awready_q;
  logic wready_q;
  logic bvalid_q;

  // Keep every output low in reset, as the subordinate side of the bus must
  assign arready = arready_q && rst_n;
  assign rvalid  = rvalid_q && rst_n;
  assign awready = awready_q && rst_n;
  assign wready  = wready_q && rst_n;
  assign bvalid  = bvalid_q && rst_n;

  // Settings access
  function automatic void set_seed(input int unsigned seed);
    random_state = (seed == 0) ? 32'h9e37_79b9 : seed;
  endfunction

  function automatic void set_timing(input int unsigned rd_latency, input int unsigned wr_latency,
                                     input int unsigned ar_pct, input int unsigned r_pct,
                                     input int unsigned aw_pct, input int unsigned w_pct,
                                     input int unsigned b_pct);
    read_latency_max = rd_latency;
    write_latency_max = wr_latency;
    arready_pct = ar_pct;
    rvalid_pct = r_pct;
    awready_pct = aw_pct;
    wready_pct = w_pct;
    bvalid_pct = b_pct;
  endfunction

  function automatic void set_other_ids(input bit on);
    other_ids = on;
  endfunction

  function automatic void add_read_error(input int unsigned number, input logic [1:0] resp);
    read_error_by_number[number] = resp;
  endfunction

  function automatic void add_read_error_address(input logic [AXI_ADDR_W-1:0] addr);
    read_error_addresses.push_back(addr);
  endfunction

  function automatic void add_read_error_cover(input logic [AXI_ADDR_W-1:0] addr,
                                               input logic [1:0] resp, input int unsigned skip);
    read_error_covers.push_back(addr);
    read_error_cover_resps.push_back(resp);
    read_error_cover_skips.push_back(skip);
  endfunction

  function automatic void add_write_error(input int unsigned number, input logic [1:0] resp);
    write_error_by_number[number] = resp;
  endfunction

  function automatic void add_write_error_cover(input logic [AXI_ADDR_W-1:0] addr,
                                                input logic [1:0] resp);
    write_error_covers.push_back(addr);
    write_error_cover_resps.push_back(resp);
  endfunction

  function automatic void hold_write_response(input int unsigned number);
    write_hold_by_number[number] = 1'b1;
  endfunction

  // Arm a hold on the write burst whose data completes every byte of a strided region
  function automatic void hold_write_response_at_fill(
      input logic [AXI_ADDR_W-1:0] base, input int unsigned rows, input int unsigned row_bytes,
      input logic [AXI_ADDR_W-1:0] stride);
    fill_base = base;
    fill_rows = rows;
    fill_row_bytes = row_bytes;
    fill_stride = stride;
    fill_total = longint'(rows) * longint'(row_bytes);
    fill_count = 0;
    fill_armed = 1'b1;
  endfunction

  function automatic bit in_fill_region(input logic [AXI_ADDR_W-1:0] byte_addr);
    logic [AXI_ADDR_W-1:0] offset;
    if (byte_addr < fill_base) begin
      return 1'b0;
    end
    offset = byte_addr - fill_base;
    return offset / fill_stride < AXI_ADDR_W'(fill_rows) &&
        offset % fill_stride < AXI_ADDR_W'(fill_row_bytes);
  endfunction

  // Count the region bytes a beat writes for the first time
  function automatic void count_fill(input index_t index, input logic [AXI_STRB_W-1:0] strb);
    logic [AXI_STRB_W-1:0] earlier;
    earlier = written.exists(index) ? written[index] : '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b] && !earlier[b] && in_fill_region({index, BEAT_SHIFT'(b)})) begin
        fill_count++;
      end
    end
  endfunction

  // Release the response held at the queue head, or else the oldest hold still armed
  function automatic void release_write_response();
    int unsigned number;
    if (response_queue.size() != 0 && write_hold_by_number.exists(response_queue[0].number)) begin
      write_hold_by_number.delete(response_queue[0].number);
    end else if (write_hold_by_number.first(number) != 0) begin
      write_hold_by_number.delete(number);
    end
  endfunction

  // Open a traffic span at the current counts
  function automatic void traffic_begin();
    meter_open = 1'b1;
    meter_started = 1'b0;
    meter_first = 0;
    meter_read_beats = read_beats;
    meter_write_beats = write_beats;
    meter_strobe_bytes = write_strobe_bytes;
    meter_read_bursts = read_bursts;
    meter_write_bursts = write_bursts;
  endfunction

  // Close the span, which holds a figure only when a command was accepted and answered in it
  function automatic bit traffic_end(
      output longint unsigned read_bytes, output longint unsigned write_bytes,
      output longint unsigned strobe_bytes, output int unsigned read_count,
      output int unsigned write_count, output longint unsigned first, output longint unsigned last);
    read_bytes = (read_beats - meter_read_beats) * AXI_BEAT_BYTES;
    write_bytes = (write_beats - meter_write_beats) * AXI_BEAT_BYTES;
    strobe_bytes = write_strobe_bytes - meter_strobe_bytes;
    read_count = read_bursts - meter_read_bursts;
    write_count = write_bursts - meter_write_bursts;
    first = meter_first;
    last = last_response;
    traffic_end = meter_open && meter_started && last_response >= meter_first;
    meter_open = 1'b0;
  endfunction

  // Random source
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic int unsigned latency(input int unsigned maximum);
    return next_random() % (maximum + 1);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      value[32*i+:32] = next_random();
    end
    return value;
  endfunction

  // Answer with the request's ID, or with another one drawn per burst
  function automatic logic [AXI_ID_W-1:0] response_id(input logic [AXI_ID_W-1:0] id);
    if (!other_ids) begin
      return id;
    end
    return id ^ AXI_ID_W'(1 + next_random() % ((1 << AXI_ID_W) - 1));
  endfunction

  // Only SLVERR and DECERR fail, because EXOKAY carries data like OKAY
  function automatic bit carries_data(input logic [1:0] resp);
    return resp == AXI_RESP_OKAY || resp == AXI_RESP_EXOKAY;
  endfunction

  // Beat access
  function automatic index_t beat_index(input logic [AXI_ADDR_W-1:0] addr, input int unsigned beat);
    return index_t'(addr >> BEAT_SHIFT) + index_t'(beat);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(input index_t index);
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic void poke(input index_t index, input logic [AXI_DATA_W-1:0] data,
                               input logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] value;
    value = peek(index);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) begin
        value[8*b+:8] = data[8*b+:8];
      end
    end
    memory[index] = value;
  endfunction

  // Count bytes written in [low, high) since the start of the run
  function automatic longint unsigned written_bytes(input logic [AXI_ADDR_W-1:0] low,
                                                    input logic [AXI_ADDR_W-1:0] high);
    longint unsigned count = 0;
    index_t index;
    logic [AXI_ADDR_W-1:0] byte_addr;
    if (written.first(index) != 0) begin
      do begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          byte_addr = {index, BEAT_SHIFT'(b)};
          if (written[index][b] && byte_addr >= low && byte_addr < high) begin
            count++;
          end
        end
      end while (written.next(
          index
      ) != 0);
    end
    return count;
  endfunction

  // Fail the next reads of one 16-byte word, whatever burst takes it
  // A count of 0 fails every read, and the response OKAY clears the word. The first skip reads
  // return the word's data, so a case can fail the word in one reader's bursts and not in those
  // of the readers before it.
  function automatic void set_read_error_word(input logic [AXI_ADDR_W-1:0] addr,
                                              input logic [1:0] resp, input int unsigned reads,
                                              input int unsigned skip);
    if (resp == AXI_RESP_OKAY) begin
      read_error_words.delete(beat_index(addr, 0));
    end else begin
      read_error_words[beat_index(addr, 0)] = '{resp: resp, reads: reads, skip: skip};
    end
  endfunction

  // Take the response of one read beat, counting down the reads a failed word has left
  function automatic logic [1:0] word_response(input index_t index, input logic [1:0] resp);
    logic [1:0] word_resp;
    if (!carries_data(resp) || !read_error_words.exists(index)) begin
      return resp;
    end
    if (read_error_words[index].skip != 0) begin
      read_error_words[index].skip--;
      return resp;
    end
    word_resp = read_error_words[index].resp;
    if (read_error_words[index].reads == 1) begin
      read_error_words.delete(index);
    end else if (read_error_words[index].reads > 1) begin
      read_error_words[index].reads--;
    end
    return word_resp;
  endfunction

  // Split a line at its blanks
  function automatic void split_fields(input string text, output string fields[$]);
    string field = "";
    fields = {};
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\r") begin
        if (field.len() != 0) begin
          fields.push_back(field);
        end
        field = "";
      end else begin
        field = {field, text.substr(i, i)};
      end
    end
    if (field.len() != 0) begin
      fields.push_back(field);
    end
  endfunction

  // Load an image file of address and data lines
  // A line RDERR_WORD <address> [<response> [<reads> [<skip>]]] sets the read response of that
  // word instead of its data, so a case can fail single words while their contents stay as they are.
  // Its fields are read one at a time, because $sscanf gives -1 for a line that ends before the
  // last field of its format.
  function automatic int load_image(input string path);
    int fd;
    int lines = 0;
    string text;
    string fields[$];
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    int unsigned reads;
    int unsigned skip;
    bit parsed;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return -1;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%h %h", addr, data) == 2) begin
        memory[beat_index(addr, 0)] = data;
        lines++;
        continue;
      end
      split_fields(text, fields);
      if (fields.size() == 0 || fields[0] != "RDERR_WORD") begin
        continue;
      end

      // Take the failed word's fields
      resp   = AXI_RESP_SLVERR;
      reads  = 0;
      skip   = 0;
      parsed = fields.size() >= 2 && fields.size() <= 5 && $sscanf(fields[1], "%h", addr) == 1;
      if (parsed && fields.size() >= 3) begin
        parsed = $sscanf(fields[2], "%h", resp) == 1;
      end
      if (parsed && fields.size() >= 4) begin
        parsed = $sscanf(fields[3], "%d", reads) == 1;
      end
      if (parsed && fields.size() >= 5) begin
        parsed = $sscanf(fields[4], "%d", skip) == 1;
      end
      if (!parsed) begin
        $error("axi memory: cannot read the image line '%s' of %s", text, path);
        $fclose(fd);
        return -1;
      end
      set_read_error_word(addr, resp, reads, skip);
      $display(
          "[%0d] axi memory: %0d read(s) of the word at %010h after the first %0d answer resp %0d (0: every read)",
          cycle, reads, {addr[AXI_ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)}, skip, resp);
      lines++;
    end
    $fclose(fd);
    return lines;
  endfunction

  // Compare an expectation file, one check per 8-byte record with any strobe set
  function automatic int check_image(input string path, output int records);
    int fd;
    int mismatches = 0;
    string text;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] expected;
    logic [AXI_DATA_W-1:0] seen;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] mask;
    logic [AXI_DATA_W-1:0] difference;
    records = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return -1;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%h %h %h", addr, expected, strb) != 3) begin
        continue;
      end
      seen = peek(beat_index(addr, 0));
      for (int b = 0; b < AXI_STRB_W; b++) begin
        mask[8*b+:8] = {8{strb[b]}};
      end
      for (int half = 0; half < 2; half++) begin
        if (strb[8*half+:8] == '0) begin
          continue;
        end
        records++;
        difference = (seen ^ expected) & mask;
        if (difference[64*half+:64] != '0) begin
          if (mismatches < REPORT_LIMIT) begin
            $display("  mismatch at %010h: expected %016h seen %016h (strobe %02h)",
                     {addr[AXI_ADDR_W-1:4], 4'h0} + AXI_ADDR_W'(8 * half), expected[64*half+:64],
                     seen[64*half+:64], strb[8*half+:8]);
          end
          mismatches++;
        end
      end
    end
    $fclose(fd);
    return mismatches;
  endfunction

  // Accept a read burst and decide its response
  function automatic void accept_read();
    burst_t burst;
    burst.addr = araddr;
    burst.len = arlen;
    burst.id = response_id(arid);
    burst.resp = AXI_RESP_OKAY;
    burst.number = read_bursts;
    burst.due = cycle + longint'(latency(read_latency_max));
    if (read_error_by_number.exists(read_bursts)) begin
      burst.resp = read_error_by_number[read_bursts];
    end
    foreach (read_error_addresses[i]) begin
      if (read_error_addresses[i] == araddr) begin
        burst.resp = AXI_RESP_SLVERR;
        read_error_addresses.delete(i);
        break;
      end
    end
    foreach (read_error_covers[i]) begin
      if (read_error_covers[i] >> BEAT_SHIFT >= araddr >> BEAT_SHIFT &&
          read_error_covers[i] >> BEAT_SHIFT <= (araddr >> BEAT_SHIFT) + AXI_ADDR_W'(arlen)) begin
        if (read_error_cover_skips[i] != 0) begin
          read_error_cover_skips[i]--;
          break;
        end
        burst.resp = read_error_cover_resps[i];
        read_error_covers.delete(i);
        read_error_cover_resps.delete(i);
        read_error_cover_skips.delete(i);
        break;
      end
    end
    if (burst.resp != AXI_RESP_OKAY) begin
      $display("[%0d] axi memory: read burst %0d at %010h answers resp %0d", cycle, read_bursts,
               araddr, burst.resp);
    end
    read_queue.push_back(burst);
    read_bursts++;
  endfunction

  // Accept a write burst and decide its response
  function automatic void accept_write();
    burst_t burst;
    burst.addr = awaddr;
    burst.len = awlen;
    burst.id = response_id(awid);
    burst.resp = AXI_RESP_OKAY;
    burst.number = write_bursts;
    burst.due = 0;
    if (write_error_by_number.exists(write_bursts)) begin
      burst.resp = write_error_by_number[write_bursts];
    end
    foreach (write_error_covers[i]) begin
      if (write_error_covers[i] >> BEAT_SHIFT >= awaddr >> BEAT_SHIFT &&
          write_error_covers[i] >> BEAT_SHIFT <= (awaddr >> BEAT_SHIFT) + AXI_ADDR_W'(awlen)) begin
        burst.resp = write_error_cover_resps[i];
        write_error_covers.delete(i);
        write_error_cover_resps.delete(i);
        break;
      end
    end
    if (burst.resp != AXI_RESP_OKAY) begin
      $display("[%0d] axi memory: write burst %0d at %010h answers resp %0d", cycle, write_bursts,
               awaddr, burst.resp);
    end
    write_address_queue.push_back(burst);
    write_bursts++;
  endfunction

  // Store data beats once their address is known; failed bursts store nothing
  function automatic void retire_write_beats();
    burst_t burst;
    beat_t  beat;
    index_t index;
    while (write_address_queue.size() != 0 && write_beat_queue.size() != 0) begin
      burst = write_address_queue[0];
      beat  = write_beat_queue.pop_front();
      index = beat_index(burst.addr, write_beat);
      if (beat.last != (write_beat == int'(burst.len))) begin
        $error("axi memory: wlast %0d on beat %0d of write burst %0d (%0d beats)", beat.last,
               write_beat, burst.number, burst.len + 1);
      end
      if (carries_data(burst.resp) && beat.strb != '0) begin
        if (fill_armed) begin
          count_fill(index, beat.strb);
        end
        poke(index, beat.data, beat.strb);
        written[index] = (written.exists(index) ? written[index] : '0) | beat.strb;
      end
      write_beats++;
      if (write_beat == int'(burst.len)) begin
        void'(write_address_queue.pop_front());
        burst.due = cycle + longint'(latency(write_latency_max));
        if (fill_armed && fill_count == fill_total) begin
          write_hold_by_number[burst.number] = 1'b1;
          fill_armed = 1'b0;
          $display(
              "[%0d] axi memory: write burst %0d at %010h completes the region at %010h, response held",
              cycle, burst.number, burst.addr, fill_base);
        end
        response_queue.push_back(burst);
        write_beat = 0;
      end else begin
        write_beat++;
      end
    end
  endfunction

  // Drop every transaction in reset; contents stay
  function automatic void drop_all();
    read_queue.delete();
    write_address_queue.delete();
    write_beat_queue.delete();
    response_queue.delete();
    read_beat  = 0;
    write_beat = 0;
  endfunction

  // Bus activity
  // The model keeps its queues and counters in blocking assignments, so every step below sees
  // the effect of the one above within the edge. Outputs are driven with nonblocking ones.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      drop_all();
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      // Note the first command of an open traffic span
      if (meter_open && !meter_started && (arvalid && arready || awvalid && awready)) begin
        meter_started = 1'b1;
        meter_first   = cycle;
      end

      // Take handshakes of this edge
      if (arvalid && arready) begin
        accept_read();
      end
      if (rvalid && rready) begin
        read_beats++;
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          last_response = cycle;
        end else begin
          read_beat++;
        end
      end
      if (awvalid && awready) begin
        accept_write();
      end
      if (wvalid && wready) begin
        write_beat_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
        write_strobe_bytes += longint'($countones(wstrb));
      end
      retire_write_beats();
      if (bvalid && bready) begin
        void'(response_queue.pop_front());
        last_response = cycle;
      end

      // Drive address and data readiness
      arready_q <= chance(arready_pct);
      awready_q <= chance(awready_pct);
      wready_q  <= chance(wready_pct);

      // Offer the next read beat once its burst is due
      if (!(rvalid && !rready)) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle && chance(rvalid_pct)) begin
          rvalid_q <= 1'b1;
          rid <= read_queue[0].id;
          beat_resp = word_response(beat_index(read_queue[0].addr, read_beat), read_queue[0].resp);
          rresp <= beat_resp;
          rlast <= read_beat == int'(read_queue[0].len);
          if (carries_data(beat_resp)) begin
            rdata <= peek(beat_index(read_queue[0].addr, read_beat));
          end else begin
            rdata <= random_beat();
          end
        end else begin
          rvalid_q <= 1'b0;
        end
      end

      // Offer the next write response once due and not held
      response_held = response_queue.size() != 0 &&
          write_hold_by_number.exists(response_queue[0].number);
      if (!(bvalid && !bready)) begin
        if (response_queue.size() != 0 && response_queue[0].due <= cycle && !response_held &&
            chance(
                bvalid_pct
            )) begin
          bvalid_q <= 1'b1;
          bid <= response_queue[0].id;
          bresp <= response_queue[0].resp;
        end else begin
          bvalid_q <= 1'b0;
        end
      end
    end

    read_outstanding  = read_queue.size();
    write_outstanding = write_address_queue.size() + response_queue.size();
    if (read_outstanding > read_outstanding_peak) begin
      read_outstanding_peak = read_outstanding;
    end
    if (write_outstanding > write_outstanding_peak) begin
      write_outstanding_peak = write_outstanding;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
