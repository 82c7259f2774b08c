// Read DMA burst accounting formal harness

module dof_rdma_formal
  import dof_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     abort,
    input logic                     cmd_valid,
    input rd_cmd_t                  cmd_data,
    input logic                     check_cmd_valid,
    input rd_cmd_t                  check_cmd_data,
    input logic                     arready,
    input logic                     rvalid,
    input logic    [AXI_DATA_W-1:0] rdata,
    input logic    [           1:0] rresp,
    input logic                     release_slot,
    input logic                     pop_row
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned QUEUE_W = 4;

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

  // Burst generator and tag queue of the unit
  // The realigner is replaced by free row pops and slot releases, limited to what it could
  // legally do, so the proof covers every realigner timing.
  localparam int unsigned SLOT_W = $clog2(dof_rdma_pkg::BUFFER_DEPTH + 1);

  logic cmd_ready;
  logic check_cmd_ready;
  logic arvalid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [dof_rdma_pkg::BURST_LEN_W-1:0] arlen;
  logic burst_load;
  logic [dof_rdma_pkg::BURST_LEN_W-1:0] burst_len_m1;
  logic tag_space;
  logic row_push;
  dof_rdma_pkg::row_desc_t row_push_desc;
  logic row_space;
  logic row_valid;
  dof_rdma_pkg::row_desc_t row_desc;
  logic slot_release;
  logic row_pop;
  logic burst_idle;
  logic rready;
  logic rlast;
  logic buffer_we;
  logic [$clog2(dof_rdma_pkg::BUFFER_DEPTH)-1:0] buffer_waddr;
  logic [AXI_DATA_W:0] buffer_wdata;
  logic tag_idle;
  logic unit_idle;

  dof_rdma_burst u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .loader_cmd_valid(cmd_valid),
      .loader_cmd_ready(cmd_ready),
      .loader_cmd_data (cmd_data),
      .check_cmd_valid (check_cmd_valid),
      .check_cmd_ready (check_cmd_ready),
      .check_cmd_data  (check_cmd_data),
      .ar_valid        (arvalid),
      .ar_ready        (arready),
      .ar_addr         (araddr),
      .ar_len          (arlen),
      .burst_load      (burst_load),
      .burst_len_m1    (burst_len_m1),
      .tag_space       (tag_space),
      .row_push        (row_push),
      .row_desc        (row_push_desc),
      .row_space       (row_space),
      .slot_release    (slot_release),
      .idle            (burst_idle)
  );

  dof_rdma_tag u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_load   (burst_load),
      .burst_len_m1 (burst_len_m1),
      .tag_space    (tag_space),
      .row_push     (row_push),
      .row_push_desc(row_push_desc),
      .row_space    (row_space),
      .row_valid    (row_valid),
      .row_desc     (row_desc),
      .row_pop      (row_pop),
      .r_valid      (rvalid),
      .r_ready      (rready),
      .r_data       (rdata),
      .r_resp       (rresp),
      .buffer_we    (buffer_we),
      .buffer_waddr (buffer_waddr),
      .buffer_wdata (buffer_wdata),
      .idle         (tag_idle)
  );

  assign unit_idle = burst_idle && tag_idle;

  // Release only written slots and pop only held rows
  logic [SLOT_W-1:0] unread;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread <= '0;
    end else begin
      unread <= unread + SLOT_W'(buffer_we) - SLOT_W'(slot_release);
    end
  end

  assign slot_release = release_slot && unread != '0;
  assign row_pop = pop_row && row_valid;

  // Offer legal commands and hold them until taken
  logic cmd_wait_q;
  rd_cmd_t cmd_data_q;

  always_ff @(posedge clk) begin
    cmd_wait_q <= checking && cmd_valid && !cmd_ready;
    cmd_data_q <= cmd_data;
  end

  assume property (@(posedge clk) !cmd_wait_q || abort || (cmd_valid && cmd_data == cmd_data_q));
  assume property (@(posedge clk) !cmd_valid || (cmd_data.rows != '0 && 32'(cmd_data.rows) <= TILE_H &&
                                                 cmd_data.row_bytes != '0 &&
                                                 cmd_data.row_bytes <= 16'd8192 &&
                                                 cmd_data.stream != STREAM_CHECK));

  // Offer check commands of one aligned row, as the ring does
  logic check_wait_q;
  rd_cmd_t check_data_q;

  always_ff @(posedge clk) begin
    check_wait_q <= checking && check_cmd_valid && !check_cmd_ready;
    check_data_q <= check_cmd_data;
  end

  assume property (@(posedge clk) !check_wait_q || abort ||
                   (check_cmd_valid && check_cmd_data == check_data_q));
  assume property (@(posedge clk) !check_cmd_valid ||
                   (check_cmd_data.stream == STREAM_CHECK && check_cmd_data.rows == 9'd1 &&
                    check_cmd_data.row_bytes != '0 && check_cmd_data.row_bytes <= 16'd2048 &&
                    check_cmd_data.row_bytes[3:0] == 4'h0 && check_cmd_data.base[3:0] == 4'h0));

  // Hold abort until the unit is idle
  logic abort_q;

  always_ff @(posedge clk) begin
    abort_q <= checking && abort;
  end

  assume property (@(posedge clk) !abort_q || abort || unit_idle);

  // Count bursts at the port
  // The subordinate returns each burst's beats in order with RLAST on the beat its ARLEN names.
  logic ar_take;
  logic r_take;
  logic r_done;
  logic [COUNT_W-1:0] open_bursts;
  logic [QUEUE_W-1:0] length_queue[AXI_MAX_OUTSTANDING];
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [QUEUE_W-1:0] beat_count;
  logic [QUEUE_W-1:0] head_length;
  logic ar_check;
  logic [AXI_MAX_OUTSTANDING-1:0] check_queue;
  logic head_check;
  logic [COUNT_W-1:0] check_bursts;

  assign ar_take = arvalid && arready;
  assign head_check = check_queue[queue_head];
  assign r_take = rvalid && rready;
  assign head_length = length_queue[queue_head];
  assign rlast = beat_count == head_length;
  assign r_done = r_take && rlast;

  assume property (@(posedge clk) !rvalid || open_bursts != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      beat_count  <= '0;
    end else begin
      open_bursts <= open_bursts + COUNT_W'(ar_take) - COUNT_W'(r_done);
      if (ar_take) begin
        length_queue[queue_tail] <= arlen;
        check_queue[queue_tail] <= ar_check;
        queue_tail <= queue_tail + QUEUE_W'(1);
      end
      if (r_take) begin
        beat_count <= rlast ? '0 : beat_count + QUEUE_W'(1);
      end
      if (r_done) begin
        queue_head <= queue_head + QUEUE_W'(1);
      end
    end
  end

  // Mark the bursts of check rows
  always_ff @(posedge clk) begin
    if (burst_load) begin
      ar_check <= row_push_desc.check;
    end
  end

  // Follow the unit's retirement of the last beat
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= r_done;
    end
  end

  // Check the outstanding count
  assert property (@(posedge clk) !checking || open_bursts <= COUNT_W'(AXI_MAX_OUTSTANDING));
  assert property (@(posedge clk) !checking || !ar_take || !r_done ||
                   open_bursts != COUNT_W'(AXI_MAX_OUTSTANDING + 1));
  assert property (@(posedge clk) !checking || 32'(arlen) <= AXI_MAX_BEATS - 1 || !arvalid);

  // Check that every burst retires exactly once, at its last beat
  assert property (@(posedge clk) !checking || u_tag.retire == done_q);
  assert property (@(posedge clk) !checking ||
                   COUNT_W'(u_tag.inflight) == open_bursts + COUNT_W'(arvalid) + COUNT_W'(done_q));

  // Tie the tag queue to the bursts at the port
  // These invariants make the accounting inductive. The tag queue still holds a burst for
  // one cycle after its last beat, and already holds the burst whose address waits.
  logic take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= r_take;
    end
  end

  assert property (@(posedge clk) !checking || u_tag.rx_valid == take_q);
  assert property (@(posedge clk) !checking || (open_bursts == '0 ? beat_count == '0 : beat_count <= head_length));
  assert property (@(posedge clk) !checking || queue_tail == queue_head + QUEUE_W'(open_bursts));
  assert property (@(posedge clk) !checking || !done_q || take_q);
  assert property (@(posedge clk) !checking ||
                   beat_count == (done_q ? '0 : u_tag.beat_index + QUEUE_W'(take_q)));
  assert property (@(posedge clk) !checking ||
                   u_tag.u_burst_queue.read_pointer == queue_head - QUEUE_W'(done_q));
  assert property (@(posedge clk) !checking ||
                   u_tag.u_burst_queue.write_pointer == queue_tail + QUEUE_W'(arvalid));
  assert property (@(posedge clk) !checking || !done_q || u_tag.tag_len_m1 == u_tag.beat_index);
  assert property (@(posedge clk) !checking || done_q || open_bursts == '0 ||
                   u_tag.tag_len_m1 == head_length);
  assert property (@(posedge clk) !checking || u_tag.inflight <= 5'd16);
  assert property (@(posedge clk) !checking || !u_tag.u_burst_queue.in_ready ||
                   u_tag.u_burst_queue.count != 5'd16);
  assert property (@(posedge clk) !checking ||
                   u_tag.u_burst_queue.out_valid == (u_tag.u_burst_queue.count != '0));


  // Count the check bursts at the port
  logic [AXI_MAX_OUTSTANDING-1:0] open_check;

  always_comb begin
    check_bursts = '0;
    for (int unsigned entry = 0; entry < AXI_MAX_OUTSTANDING; entry++) begin
      check_bursts = check_bursts + COUNT_W'(open_check[entry]);
    end
  end

  for (genvar entry = 0; entry < AXI_MAX_OUTSTANDING; entry++) begin : g_entry
    logic [QUEUE_W-1:0] offset;
    logic [QUEUE_W-1:0] held_length;
    logic [QUEUE_W-1:0] sent_length;

    assign offset = QUEUE_W'(entry) - queue_head;
    assign held_length = u_tag.u_burst_queue.g_flops.storage[entry];
    assign sent_length = length_queue[entry];
    assign open_check[entry] = COUNT_W'(offset) < open_bursts && check_queue[entry];
    assert property (@(posedge clk) !checking || COUNT_W'(offset) >= open_bursts ||
                     held_length == sent_length);
    assert property (@(posedge clk) !checking || !arvalid || QUEUE_W'(entry) != queue_tail ||
                     held_length == arlen);
  end

`ifdef DOF_FORMAL_SPACE
  // Check that buffer space covers every requested beat
  // This check is bounded only. Its induction needs the sum of the queued lengths, which the
  // solvers do not close in reasonable time.
  // Free slots, unread beats, the beat on its way to the buffer, the beats the subordinate
  // still owes and those of the waiting address add up to the whole buffer.
  logic [SLOT_W+1:0] owed_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_beats <= '0;
    end else begin
      owed_beats <= owed_beats + (ar_take ? (SLOT_W + 2)'(arlen) + (SLOT_W + 2)'(1) : '0) -
          (SLOT_W + 2)'(r_take);
    end
  end

  assert property (@(posedge clk) !checking ||
                   (SLOT_W + 2)'(u_burst.slots_free) + (SLOT_W + 2)'(unread) + (SLOT_W + 2)'(take_q) +
                   owed_beats + (arvalid ? (SLOT_W + 2)'(arlen) + (SLOT_W + 2)'(1) : '0) ==
                   (SLOT_W + 2)'(dof_rdma_pkg::BUFFER_DEPTH));
  assert property (@(posedge clk) !checking ||
                   (32'(u_burst.slots_free) <= dof_rdma_pkg::BUFFER_DEPTH &&
                    32'(unread) <= dof_rdma_pkg::BUFFER_DEPTH));
`endif

  // Check the check stream's rows and their issue priority
  // A check row's beats pass the realigner unchanged, so its descriptor is aligned.
  assert property (@(posedge clk) !checking || !row_push || !row_push_desc.check ||
                   (row_push_desc.offset == '0 && !row_push_desc.extra_beat &&
                    row_push_desc.last_bytes_m1 == 4'hF && row_push_desc.stream == STREAM_CHECK));
  assert property (@(posedge clk) !checking || !row_push || row_push_desc.check ||
                   row_push_desc.stream != STREAM_CHECK);
  // These invariants keep the rows of each source apart for the induction.
  assert property (@(posedge clk) !checking || !u_burst.g_seq[dof_rdma_pkg::SOURCE_CHECK].seq_active ||
                   (u_burst.g_seq[dof_rdma_pkg::SOURCE_CHECK].seq_stream == STREAM_CHECK &&
                    u_burst.g_seq[dof_rdma_pkg::SOURCE_CHECK].seq_addr[3:0] == '0 &&
                    u_burst.g_seq[dof_rdma_pkg::SOURCE_CHECK].seq_bytes_m1[3:0] == 4'hF &&
                    u_burst.g_seq[dof_rdma_pkg::SOURCE_CHECK].seq_rows_m1 == '0 &&
                    !u_burst.g_seq[dof_rdma_pkg::SOURCE_CHECK].cmd_ready));
  assert property (@(posedge clk) !checking || !u_burst.g_seq[dof_rdma_pkg::SOURCE_LOADER].seq_active ||
                   (u_burst.g_seq[dof_rdma_pkg::SOURCE_LOADER].seq_stream != STREAM_CHECK &&
                    !u_burst.g_seq[dof_rdma_pkg::SOURCE_LOADER].cmd_ready));
  assert property (@(posedge clk) !checking || !u_burst.row_valid ||
                   (u_burst.row_desc.check == (u_burst.row_desc.stream == STREAM_CHECK) &&
                    (!u_burst.row_desc.check || (u_burst.row_desc.offset == '0 &&
                                                 !u_burst.row_desc.extra_beat &&
                                                 u_burst.row_desc.last_bytes_m1 == 4'hF))));
  assert property (@(posedge clk) !checking ||
                   !u_burst.row_take[dof_rdma_pkg::SOURCE_LOADER] ||
                   (!u_burst.row_ready[dof_rdma_pkg::SOURCE_CHECK] && !check_cmd_valid));
  assert property (@(posedge clk) !checking || !abort || u_burst.row_take == '0);

  // Check read data acceptance and idle
  assert property (@(posedge clk) !checking || open_bursts == '0 || rready);
  assert property (@(posedge clk) !checking || !unit_idle || (open_bursts == '0 && !arvalid &&
                                                              u_burst.row_ready == '0));

  // Check that a presented address stays until taken, abort or not
  logic ar_wait_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [dof_rdma_pkg::BURST_LEN_W-1:0] arlen_q;

  always_ff @(posedge clk) begin
    ar_wait_q <= checking && arvalid && !arready;
    araddr_q  <= araddr;
    arlen_q   <= arlen;
  end

  assert property (@(posedge clk) !checking || !ar_wait_q ||
                   (arvalid && araddr == araddr_q && arlen == arlen_q));

  // Reach a full set of outstanding bursts and an abort that drains them
  cover property (@(posedge clk) checking && open_bursts == COUNT_W'(AXI_MAX_OUTSTANDING));
  cover property (@(posedge clk) checking && abort_q && open_bursts == COUNT_W'(1) && r_done);

  // Reach both streams in flight, a check row waiting for a loader row and an abort that
  // drains a check burst last
  cover property (@(posedge clk) checking && open_bursts == COUNT_W'(AXI_MAX_OUTSTANDING) &&
                  check_bursts != '0 && check_bursts != open_bursts);
  cover property (@(posedge clk) checking && u_burst.row_ready[dof_rdma_pkg::SOURCE_CHECK] &&
                  u_burst.row_valid && !u_burst.row_desc.check && u_burst.burst_load);
  cover property (@(posedge clk) checking && abort_q && open_bursts == COUNT_W'(1) && r_done &&
                  head_check && check_cmd_valid);

endmodule
