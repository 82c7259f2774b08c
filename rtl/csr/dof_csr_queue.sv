// Frame job queue

module dof_csr_queue
  import dof_pkg::*;
#(
    localparam int unsigned POINTER_W = $clog2(QUEUE_DEPTH),
    localparam int unsigned LEVEL_W   = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Push checks and push
    input  logic        push,
    input  queued_job_t push_job,
    output logic        push_full,
    output logic        push_duplicate,

    // Flush of every queued job
    input logic flush,

    // Pop of the head; head_job follows one cycle after pop
    input  logic                     pop,
    output logic        [ TAG_W-1:0] head_tag,
    output logic        [PSET_W-1:0] head_pset,
    output queued_job_t              head_job,

    // Running job
    input logic              run_valid,
    input logic [ TAG_W-1:0] run_tag,
    input logic [PSET_W-1:0] run_pset,

    output logic [LEVEL_W-1:0] level,
    output logic [  PSETS-1:0] set_in_use
);

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(QUEUE_DEPTH);

  logic [QUEUE_DEPTH-1:0]             slot_valid;
  logic [QUEUE_DEPTH-1:0][ TAG_W-1:0] slot_tag;
  logic [QUEUE_DEPTH-1:0][PSET_W-1:0] slot_pset;
  logic [  POINTER_W-1:0]             head_pointer;
  logic [  POINTER_W-1:0]             tail_pointer;
  logic [QUEUE_DEPTH-1:0]             tag_match;
  logic                               push_accept;

  // Compare the pushed tag with every job in use
  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      tag_match[slot] = slot_valid[slot] && slot_tag[slot] == push_job.tag;
    end
  end

  assign push_full = level == FULL_LEVEL;
  assign push_duplicate = (|tag_match) || (run_valid && run_tag == push_job.tag);
  assign push_accept = push && !push_full && !push_duplicate;

  // Mark parameter sets named by queued or running jobs
  always_comb begin
    set_in_use = '0;
    if (run_valid) begin
      set_in_use[run_pset] = 1'b1;
    end
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (slot_valid[slot]) begin
        set_in_use[slot_pset[slot]] = 1'b1;
      end
    end
  end

  assign head_tag  = slot_tag[head_pointer];
  assign head_pset = slot_pset[head_pointer];

  // Advance pointers and slot flags
  // A flush keeps a job popped in the same cycle, because that job has started.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid   <= '0;
      head_pointer <= '0;
      tail_pointer <= '0;
      level        <= '0;
    end else begin
      if (pop) begin
        slot_valid[head_pointer] <= 1'b0;
        head_pointer <= head_pointer + POINTER_W'(1);
      end
      if (flush) begin
        slot_valid   <= '0;
        tail_pointer <= pop ? head_pointer + POINTER_W'(1) : head_pointer;
        level        <= '0;
      end else begin
        if (push_accept) begin
          slot_valid[tail_pointer] <= 1'b1;
          tail_pointer <= tail_pointer + POINTER_W'(1);
        end
        if (push_accept && !pop) begin
          level <= level + LEVEL_W'(1);
        end else if (pop && !push_accept) begin
          level <= level - LEVEL_W'(1);
        end
      end
    end
  end

  // Store tags and set numbers
  always_ff @(posedge clk) begin
    if (push_accept) begin
      slot_tag[tail_pointer]  <= push_job.tag;
      slot_pset[tail_pointer] <= push_job.pset;
    end
  end

  // Store job descriptors
  dof_rf_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(queued_job_t))
  ) u_store (
      .clk  (clk),
      .we   (push_accept),
      .waddr(tail_pointer),
      .wdata(push_job),
      .re   (pop),
      .raddr(head_pointer),
      .rdata(head_job)
  );

endmodule
