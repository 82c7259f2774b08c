=========
Test plan
=========

Every feature of the specification and every hazard of doc/design.rst and
doc/design_review.rst is listed below with the test or proof that covers it
and the cover point that shows the case was reached. Unit tests are named by
their ``make test`` target, top-level cases by their name in dv/tests/cases
(random scenarios by the name dv/model/gen_random.py gives them) and proofs
by their ``make formal`` group. Each case compares every record
with dv/model/dof_fixed.py, except in a read-error tile whose case fails a
whole burst, which is checked as the sign-off guide describes (Checks with
limits). A case that fails single words (section Forward-backward check)
compares every record of its read-error tiles. The bound checkers of
rtl/dof_chk.f run in every unit test of their unit and in every top-level
case.

Each case in which no job is aborted and the block is not reset also
compares its passes with the model, in order: the job, tile, level, kind,
warp bit and omega of every pass (the ``PASSES`` check of the testbench). A
missing or extra pass, or a pass started at another omega, fails the case.
The omega is not compared on a measurement pass, which has none, nor in a
tile with the guard on that loses a whole burst, whose update sums depend on
which beats the burst zeroes. No case has such a tile. The section Scenario
player of "Top-level testbench" gives the file format.

A case written for an outcome of the model, such as a pass count, a prior
kept or rejected, the guard firing, ``PASS_LIMIT``, a flagged record or an
update sum or residual exactly on its threshold, states it in the ``expect``
entry of its job, and dv/model/gen_cases.py fails on the case when the
model does not reach it.

Running the plan
================

You measure the plan with ``make coverage``. It runs ``make test
COVERAGE=1``, which builds every test model once with line, branch and user
coverage and runs the tests of ``make test`` on their seeds, and then
``make coverage-report``. The report merges the data of every unit test seed,
top-level case and random scenario and gives the line and branch figures of
rtl/ per unit and in total against 90%. It fails when a unit test seed or a
set of cases has left no data. The cover points are ``cover property``
statements in the bound checkers under rtl/chk. Each is named by its label,
and its hits are added up over every testbench and checker instance. The
run fails when a point listed in dv/coverage/cover_points.txt is missing or
has no hits, and when a checker holds a point that is not listed.

The random scenarios of ``make test`` are seeds 1 to 12 of
dv/model/gen_random.py, drawn once with one-level jobs (``rnd_m1`` to
``rnd_m12``) and once with parameter sets of one to three levels
(``rml_m1`` to ``rml_m12``). You can run other seeds with ``make test-random
RANDOM_SEEDS=101-236``. A scenario runs one to three phases. Each phase
programs the parameter sets that its jobs name, pushes one to four jobs,
waits until the block is idle and then compares every record, statistics
record, register, log entry and camera context with the model. The first
phase of seed n is a plain run, a queue, an abort, a read error or a write
error, in that order for n mod 5 from 0 to 4.

An abort phase pushes two jobs and aborts the first. Seven aborts in ten
end a bus stall of 1,000 to 20,000 cycles, drawn from a random stream of
its own, and the others come after a random wait or with a read or write
burst outstanding. Most stalls hold the write responses of the aborted job
from its first record burst, and in a multi-level job of more than one tile
the stall is counted from the start of the second tile's first L0 pass,
which waits for the held drain. The other stalls hold the read data. The
stall is released before the abort, with it or up to 2,000 cycles after
it, and most late releases come within 8 cycles, so the aborting job
completes at once. The second job is then compared with the model like any
other. ``rml_m7`` holds the responses of a two-level, two-tile job for
9,381 cycles of that wait and releases them 6 cycles after the abort,
which is the case in which the gradient filter kept beats across an abort
for the next job.

Every job names one of the four cameras and, in most jobs, a parameter set
of its own camera. Its prior source is none, address or context. An address
prior is a synthetic or random flow buffer or the last whole output of the
same camera, and a context prior mostly matches the camera's context, so
most such jobs take the output of the camera's last updating job. Bit 17
and the prior base of a job with source context hold random values, which
the block must ignore. Four jobs in five set the update bit. The
forward-backward check is enabled on 70% of the jobs whose prior is an
earlier output of their camera, by address or by context.

While jobs are queued or running, a scenario writes ``CTX_INVALIDATE`` at
random points, reprograms a set that no queued or running job names (the
writes must be applied) and writes to a set that one of them names (the
write must be refused). An invalidation that names the camera of the
running job is preceded by a read of ``STATUS`` that must show the job
busy, because an invalidation in its start cycle would change the prior it
resolves. ``RANDOM_WORK`` (16 by default) bounds the work of each phase,
counted for every job as its tiles times one more than its L0 passes,
because a tile's load can take as long as a pass.

The generator prints its counts as it writes the scenarios. The last run
of ``make test-random JOBS=2`` drew the jobs below and passed all 24
scenarios in 203 s, with 293 CPU seconds in the simulator and 12,992,098
simulated cycles, against 196 s, 284 CPU seconds and 12,878,117 cycles for
the same seeds without the stalls, on the same machine.

.. list-table::
   :header-rows: 1

   * - Drawn in seeds 1 to 12
     - ``rnd``
     - ``rml``
   * - Jobs (illegal, aborted)
     - 40 (0, 6)
     - 40 (1, 6)
   * - Aborts after a write response hold, after a read data stall
     - 1, 3
     - 3, 1
   * - Prior source none, address, context
     - 17, 10, 13
     - 10, 18, 12
   * - Context hits and misses
     - 7, 6
     - 7, 5
   * - Address priors chained to the camera's last output
     - 2
     - 5
   * - Jobs with the update bit
     - 29
     - 31
   * - Jobs with the check (with a resolved prior)
     - 10 (6)
     - 5 (5)
   * - ``CTX_INVALIDATE`` writes (while jobs wait)
     - 13 (11)
     - 14 (11)
   * - Sets reprogrammed while jobs wait
     - 4
     - 7
   * - Set writes refused
     - 11
     - 17

Seeds 101 to 130 of both kinds, run outside CI with the options of ``make
test``, drew 205 jobs, 50 context hits, 34 context misses, 47 check jobs
with a resolved prior, 65 invalidations and 62 refused set writes. Every
record, register and pass matched the model.

Before the scenarios drew cameras and contexts, a soak outside CI ran 254
scenarios (one-level seeds 101 to 218 and multi-level seeds 101 to 236,
with the options of ``make test``). Every record, register and pass
matched the model. It found one fault of the model, which counted every
prior row of a tile's window among the beats the tile reads instead of
only the rows that the coarsest level samples, and one miss of the L0 pass
limit, which is kept as the case ``r3_found_short_coarse_wready50``.

Lines that no legal input can reach are excluded in
dv/coverage/exclusions.txt with their reason. Reachable lines that no test
hits yet are entered there as gaps, also with their reason, and stay in the
figures as not covered.

Features and hazards
====================

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature or hazard
     - Test or proof
     - Cover point
   * - Single-level path from job queue to writeback, on one tile and on
       2x2 tiles
     - ``r1_one_tile`` (its L0 pass timed against 27,000 cycles),
       ``r1_two_by_two``
     - none
   * - AXI4 manager and AXI4-Lite rules, reset (Ports, Reset)
     - ``test-rdma``, ``test-wdma``, ``test-csr``; ``dof_axi_chk`` and
       ``dof_axil_chk`` in every top-level case; ``r1_reset``; proofs
       ``dof_rdma`` and ``dof_wdma``
     - none
   * - A write and a read accepted in one cycle, a second write or read
       presented while the first response is held, accesses in the first
       cycle after resets of one to three cycles, resets with a lone write
       address, lone write data or an untaken response, and both responses
       OKAY in reset after SLVERR was offered (AXI4-Lite rules, Reset)
     - ``r1_register_handshakes``, ``r1_register_reset_traffic``
     - none
   * - EXOKAY on a read and on a write response taken as OKAY, with the
       data of both bursts used and every record compared, a statistics
       record that crosses a 4 KB boundary, and a failing beat of a prior
       row that a two-level job never reads (AXI4 manager rules, Tiling)
     - ``r2_responses_without_error``
     - none
   * - ``rid`` and ``bid`` ignored: every read and write burst answered
       with an ID other than the request's, in a job that reads all five
       planes and in a job with a read error and a failed record burst
       (Ports, AXI4 manager rules)
     - ``r3_other_response_ids``
     - none
   * - Address presented and not yet accepted when an abort arrives (P1)
     - ``test-rdma``, ``test-wdma``; ``r1_abort``, ``r2_abort_tile_load``;
       proofs ``dof_rdma`` and ``dof_wdma``
     - none
   * - Luma planes, mask and record formats, any byte stride, one
       saturation code per depth (Memory formats, P4, P9)
     - ``r1_depth12``, ``r1_unaligned``, ``r1_mask_holes``,
       ``r1_half_saturated``, ``r1_partial_edges``; ``test-rdma``
       (``throughput_unaligned_rows``); ``test-pyr`` (``sat8_clusters``,
       ``sat12_clusters``)
     - none
   * - Mask plane with holes left unused by a job with the mask off, the
       saturation code of the job's own depth only, and 12-bit saturation
       decided on the low 12 bits of the container (Memory formats, Pyramid)
     - ``r3_input_validity``
     - none
   * - Prior and output buffers overlapping (P3)
     - none, because the rule binds software and the block does not detect
       it
     - none
   * - Register map and header
     - ``test-regs``, ``test-csr``; ``r1_register_map`` (reset value,
       fields, byte strobes, low address bits, unmapped, read-only and
       write-only access of every register, and reset with every register
       written and ``irq`` high); ``ctx_register_port`` (context registers
       after an illegal job, a restart, a miss and a hit, writes to them,
       and ``CTX_INVALIDATE`` without bits 3:0 and without strobes)
     - none
   * - ``PROGRESS`` inside each pass, the measurement as pass 0, and
       ``LAST_CYCLES`` of a job within 64 cycles of the span from its push
       to the read
     - ``r2_progress``
     - none
   * - ``PROGRESS`` tile column and tile row from 0 to 16, in frames of
       17 tile columns and 17 tile rows, and up to tile column 18 and tile
       row 25 with the level field in every pass, in three-level frames
       4096 wide and 4096 high
     - ``r2_progress_tile_fields``; ``hd_progress_tile_fields`` in
       ``make test-hd``
     - none
   * - ``PROGRESS`` read in every cycle of a two-tile, three-level job
       with a measured prior and two passes a level, by three runs of the
       job whose reads start one cycle apart: the level and pass change
       together at every level change and tile hand-over
     - ``r3_progress_every_cycle``
     - none
   * - ``LAST_CYCLES`` within 64 cycles of the span from the push to the
       read for a job with a read error and a failed record burst, a job
       whose response is held past the write timeout, and an aborted job
       (Completion, Abort and flush)
     - ``r1_last_cycles_outcomes``
     - none
   * - Queue, legality, completion, abort, flush and the error log (Jobs)
     - ``test-csr`` (including a flush in each cycle around a job's start,
       and an abort in a job's start cycle and the cycle after it);
       ``r1_queue_sets``, ``r1_full_queue``, ``r1_illegal``,
       ``r1_abort``, ``r1_found_nostats_then_queued``; ``r1_queue_rules``
       (a push with the running job's tag, the queue level up to 16, a
       flush with bit 0 clear, action writes with no strobes, the staging
       registers after a push, a job legal at every limit);
       ``r1_illegal_rules`` (every legality rule not in ``r1_illegal``,
       ``LAST_CYCLES`` of 10, no AXI burst); ``r1_abort_strobes``;
       ``r1_errlog_saturation`` (the lost count at 65,535);
       ``r1_found_abort_during_writes`` (an abort while the first tile's
       records are written, with a job queued behind)
     - none
   * - Camera contexts and four parameter sets (Per-camera prior
       contexts, Camera contexts): each set refused while a job names it,
       every outcome of resolution and update, ``CTX_INVALIDATE`` around a
       completion and the next start of the same camera, prior regions that
       overlap, touch or pass 2^40 on both prior sources, flush and reset
     - ``test-csr`` (against its own model of the context rules); proof
       ``dof_csr_ctx`` (k-induction at depth 3: a context changes only at an
       update, an invalidation or a reset, the invalidation wins when both
       meet, and a resolution reads the last update or invalidation before
       its cycle)
     - none
   * - An abort naming the job that already aborts, a push with its tag,
       a flush and a reset while it aborts, tag 0 in a push and an abort,
       resets in the coarse passes, the tile load and the L0 pass of
       three-level jobs, and parameter writes to the sets of flushed and
       aborted jobs (Abort and flush, Queue and start, Reset)
     - ``r2_abort_and_reset``
     - none
   * - A job after an abort that ends a long bus stall of a two-tile job
       with mask, prior and statistics (Abort and flush). Each case checks
       the aborted job's ``LAST_STATUS`` and compares every record and the
       statistics record of the same job, pushed again with a new tag, with
       the model
     - ``r3_abort_after_write_stall`` (every write response held from the
       job's start, and the abort 50,000 cycles after the first L0 pass of
       tile 1,0 starts waiting for record rows);
       ``r3_abort_after_address_stall`` (the same with ``awready`` held
       low); ``r3_abort_after_data_stall`` (the same with ``wready`` held
       low from early in the drain of tile 0,0);
       ``r3_abort_coarse_pass_write_stall`` (write responses held, and the
       abort in the fourth of six L1 passes of tile 1,0);
       ``r3_abort_read_stall_three_level`` (read data held for 30,000
       cycles in the load of tile 1,0, and the abort in the L0 pass of tile
       0,0 of a three-level job)
     - none
   * - An abort that acts in the cycle a pass would start, so the pass
       must not start (Abort and flush, and the level checker's rule that
       no pass starts while the abort is raised). The testbench times the
       abort from the gap between the passes before it and checks the
       write's cycle. The case checks each aborted job's ``LAST_STATUS``
       and compares the records of both jobs, pushed again with new tags,
       with the model
     - ``r3_abort_at_pass_start`` (the third L0 pass of a one-level job and
       the fourth L2 pass, a stored one, of a three-level job)
     - none
   * - A job after an abort that meets full buffers in the drain, the
       check and the write DMA, or error events held in the write DMA
       (Abort and flush). Each case compares the next job's records with the
       model, and the gradient filter's and write DMA's own tests abort
       with their buffers full
     - ``r3_abort_check_pipeline_full`` (every write response held in a
       check job, so the check buffer, the word buffer, the write buffer and
       the ring are full at the abort); ``r3_abort_former_waits_rows`` (the
       record former waits for rows that the drain still owns);
       ``r3_abort_write_events`` (the aborted job reports its write error and
       timeout, and the next job runs clean); ``test-grad`` (abort of 1, 2
       and 5 cycles with the output buffer full, then a pass against the
       model); ``test-wdma`` (abort with error and timeout events held back,
       idle only once every event is delivered)
     - none
   * - ``IRQ_STATUS`` clears under byte strobes, ``irq`` against
       ``IRQ_ENABLE``, log overflow and pop of an empty log
     - ``test-csr``; ``r1_register_map``
     - none
   * - Job started only while the loader sequencer is idle and the
       scheduler waits for a bank, with both tile banks at the loader
     - ``dof_tile_chk`` and ``dof_lvl_chk`` at every job start of every
       top-level case, among them jobs back to back (``r1_queue_sets``,
       ``r2_mixed_levels_queue``), a job after an abort that caught a bank
       with the solver (``r2_abort_coarse_pass``, ``r2_abort_tile_load``)
       and a job after a reset (``r1_reset``); proof ``dof_tile_start``
     - none
   * - Requests that meet on one register or resource (Order of effects)
     - ``test-csr`` (a read and a write of one register in one cycle, a
       push to a full queue in a job's start cycle, parameter writes around
       a job start, an abort in its job's completion cycle, a log pop with a
       new entry, an ``IRQ_STATUS`` clear with a new event of the same bit);
       ``r1_abort_completion_sweep`` (an abort written around its job's
       completion with the next job queued, either outcome accepted);
       ``r1_read_error`` (two tiles reading one word, which fails in the
       reads of the first tile only); ``test-rdma`` and ``test-wdma`` (an
       abort with an address presented)
     - none
   * - Read and write errors and the write timeout (Errors and timeouts,
       P2, P6)
     - ``r1_read_error``, ``r1_write_error``, ``r1_write_timeout``;
       ``hd_read_error``, ``hd_write_error``, ``hd_write_timeout``;
       ``test-wdma`` (responses on either side of the timeout, a held
       response, a full event queue under a stalled consumer); read errors
       on a plane drawn at random in the random scenarios, among them
       ``rml_m3`` (mask) and ``rml_m8`` (prior). ``r1_abort_write_held``
       aborts a job while a write response is held past the timeout.
       ``r1_mask_read_error_late`` and ``r1_prior_read_error_late`` fail
       the last burst of one tile's mask or prior plane. Proof ``dof_wdma``
       (no event lost while the consumer stalls) and the ``events`` task of
       proof ``dof_fifo``, which proves by induction, for traces of any
       length, that the 32-entry event queue passes every event on exactly
       once, in order and unchanged.
     - none
   * - Errors combined with other errors, with the queue, an abort, a reset
       and a full error log (Errors and timeouts, Error log, Abort and
       flush, Reset)
     - ``r3_error_last_tile_queued`` (DECERR on every read of one frame
       t+1 word and a failed record burst in the last tile of a job, a clean
       job queued behind it, the job-error interrupt); ``r3_read_error_coarse_passes`` (read errors on
       frame t-1 and the prior of a three-level tile that loads during the
       coarse passes of the tile before, the prior measured and kept);
       ``r3_write_error_coarse_passes`` (a failed record burst that drains
       during the next tile's coarse passes); ``r3_errlog_full_tile_errors``
       (two failed bursts in one tile give one entry, a DECERR on the
       statistics record is logged at tile 31,31, the log fills and the next
       entry is counted as lost); ``r3_abort_after_read_error`` (the aborted
       job reports the read error logged before the abort, the queued job
       is clean); ``r3_timeout_reset_queued`` (a write timeout in the last
       job of the queue, a job queued behind it that never starts, and a
       reset that empties queue and log before a clean job);
       ``r3_write_error_and_timeout`` (a failed record burst and a
       timed-out response in one job); ``r3_prior_from_error_tile`` (one
       frame t word fails in every read, and the next job reads the output
       of the read-error tile as its prior, whose conf 0 makes it zero); ``r3_read_error_second_reader`` (of two tiles
       that read one beat, only the later tile's burst fails);
       ``r3_held_response_no_timeout`` (a held response with ``WTIMEOUT``
       0 is never logged and the job waits for it)
     - none
   * - Tiling of odd and small frames (Tiling)
     - ``r1_odd_sizes``, ``r2_odd_sizes_three_level``,
       ``r2_min_size_three_level``, ``r2_tall_narrow``
     - none
   * - Width and height of 4096 at three levels, with 19 tile columns and
       26 tile rows, warp taps at frame columns and rows past 2047, errors
       logged at tile column 18 and tile row 25, and buffers in the top
       16 MB of the address space and across address bit 39 (Legality,
       Error log, Tiling, Warp)
     - ``r2_max_frame``
     - none
   * - Gradient filter, data weight and reciprocal, and a flat frame with
       zero gradients (Gradient filter)
     - ``test-grad``; ``r2_grad_params``, ``r1_flat``,
       ``r2_flat_three_level``
     - none
   * - SOR update, update sums and omega, own previous row of each stage,
       stage latency within the L2 row (SOR update, P7, P8)
     - ``test-sor`` (``l0_sum_limit`` saturates the update sum);
       ``r2_l2_row_lag``; ``r2_grad_params`` and ``r1_queue_sets`` (omega
       1.5) and the random scenarios (every omega), each pass's omega
       compared by ``PASSES``; proof ``dof_sor``
     - none
   * - Record forming and statistics (Record forming, Statistics record)
     - every top-level case compares every record and statistics word
     - none
   * - Residual sum above 2^32, so its high word (word 18) is 1, and the
       read-error tile count of word 19 saturated at 255 by 257 read-error
       tiles, with 16 log entries kept and 241 counted as lost (Statistics
       record, Error log)
     - ``hd_residual_high_word`` (1080p) and ``hd_read_error_count``
       (4096x2240) in ``make test-hd``, with the ``stats_word``
       measurement showing that the model's word reaches the value and is
       compared, and the ``containment`` measurement on every read-error
       tile
     - none
   * - Frame time of 6.0 million cycles for 1080p (Throughput and budgets)
     - ``hd_speed``, ``hd_speed_wready50`` in ``make test-hd``
     - none
   * - Mean endpoint error of at most 0.3 px on translation, rotation and
       divergence, and at most 0.02 px from the float64 model
       (dv/model/dof_float.py)
     - ``acc_translation``, ``acc_rotation``, ``acc_divergence``
       (``accuracy`` measurement)
     - none
   * - Rise of the endpoint error of at most 0.15 px with 1% noise, a 10%
       gain ramp and 1% of pixels masked
     - ``acc_robustness`` (``robustness`` measurement)
     - none
   * - AXI traffic over the job's span within the budget, and the bytes
       read and written (Throughput and budgets)
     - ``hd_speed``, ``hd_speed_wready50`` (8-bit frames, no mask or
       prior) and ``hd_traffic_full`` (12-bit frames, mask and prior) in
       ``make test-hd`` (``traffic`` measurement)
     - none
   * - Coarse sample flagged when less than half of the kernel weight is
       valid (Pyramid)
     - ``test-pyr`` (``flagged_regions``, ``all_masked``,
       ``sat8_whole_frame``); ``r2_half_saturated_three_level``,
       ``acc_robustness``
     - ``cov_pyr_l1_flagged``, ``cov_pyr_l2_flagged``
   * - Coarse sample filled from its valid taps (Pyramid, R1)
     - ``test-pyr`` (``masked_1pct``, ``masked_30pct``);
       ``r3_robustness``, ``acc_robustness``
     - ``cov_pyr_l1_filled``, ``cov_pyr_l2_filled``
   * - Coarse write port never held by the tile memory (M5)
     - ``dof_pyr_chk`` reports a lost word in every top-level case; the
       ``test-pyr`` cases keep the port ready, as the tile memory does
     - none
   * - Mask disabled after a job with a mask (M4)
     - ``test-pyr`` cases with the mask disabled; ``r2_odd_sizes_three_level``
       (a two-level job without a mask after a three-level job with one)
     - none
   * - Warp tap beyond the window reach (Warp, DR10)
     - ``test-warp`` (``l1_reach``, ``after_fill_abort``);
       ``r2_large_shift_window``, ``r2_edge_16px``
     - ``cov_warp_tap_beyond_reach``
   * - Warp tap outside the padded tile
     - ``test-warp`` (``l1_corner_top_left``, ``l1_partial_edge``);
       ``r2_corner_outward``
     - ``cov_warp_tap_beyond_tile``
   * - Warp tap outside the frame on a corner tile (DR6)
     - ``test-warp`` (``l0_small_frame``, ``l1_partial_edge``);
       ``r2_corner_outward``, ``r2_divergence_corner_outward``
     - ``cov_warp_tap_beyond_frame``
   * - Compensated sample invalid from a flagged tap (R2)
     - ``test-warp`` (every case that sends samples carries flagged
       pixels);
       ``r3_moving_defects``
     - ``cov_warp_flagged_tap``
   * - Window prefill and the L0 pass budget of 27,000 cycles (DR2)
     - ``r2_vertical_16px``, ``r1_one_tile`` and ``hd_speed`` time every
       L0 pass. The one-level 1080p cases ``r1_1080p`` and
       ``r1_frame_1080p`` (``make test-hd-slow``) miss the limit and are
       known issues
     - none
   * - Upsampling, the clamp of the last row and column (Upsampling)
     - every two- and three-level case, for example ``r2_two_level``
       and ``r2_min_size_three_level``
     - ``cov_lvl_upsample_last_row``
   * - First pass of a finer level from the propagation flow (M1)
     - ``r2_three_level_translation``, ``r2_two_level``; ``dof_sor_chk``
       join assertions
     - ``cov_lvl_upsample_l1``, ``cov_lvl_upsample_l0``,
       ``cov_sor_start_from_prop``
   * - Stored passes reuse the gradients of pass 1 of their own tile
     - ``r2_first_of_level``, ``r2_l2_row_lag``
     - ``cov_lvl_stored_l1``, ``cov_lvl_stored_l2``
   * - Later L0 passes warp by the flow upsampled from the L1 array
     - ``r2_three_level_translation``, ``r2_rotation``
     - ``cov_lvl_l0_warp_from_array``
   * - Frame reader streams the coarse planes at one word a cycle
     - every multi-level case
     - ``cov_tmem_read_coarse_plane``
   * - Stage 7 write and a flow array read in the same cycle
     - every multi-level case with stored passes, for example
       ``r2_first_of_level``
     - ``cov_coarse_read_waits_sink``
   * - Stored gradient stream held by the cascade
     - ``r2_first_of_level``, ``r2_l2_row_lag``
     - ``cov_coarse_stored_stall``
   * - Prior sampled into the coarsest flow array, xi not scaled (Prior
       sampling, P5)
     - ``r2_prior_three_level``, ``r2_two_level_prior_reject``
     - ``cov_tile_prior_to_l1_array``, ``cov_tile_prior_to_l2_array``,
       ``cov_coarse_prior_write``
   * - Loader starts a tile only after the previous tile's planes_done
     - every multi-level case, for example ``r2_first_of_level``;
       ``dof_tile_chk``
     - ``cov_tile_offer_waits_planes``
   * - Coarsest flow array released before the loader reaches the next
       prior (M2)
     - ``r2_tall_narrow``, ``r2_prior_three_level``; ``dof_tile_chk``,
       ``dof_cown_chk``; proof ``dof_cown``
     - ``cov_tile_release_before_prior``, ``cov_tile_prior_waits_release``,
       ``cov_lvl_release_two_level``, ``cov_lvl_release_three_level``
   * - Prior off, a prior with records of conf 0, and a job's own output
       read back as the next job's prior (Prior)
     - ``r1_prior``, ``r1_top_rows_flow``, ``r1_prior_wready25``
     - none
   * - Prior measurement, a measured prior kept (Prior measurement, M6)
     - ``r2_two_level_prior_reject``, ``r3_prior_reject_one_level``,
       ``r2_abort_tile_load``, ``r3_prior_kept_three_level``,
       ``r3_prior_rejected_three_level``
     - ``cov_lvl_measure_pass``, ``cov_sor_measure_result``,
       ``cov_lvl_prior_kept``
   * - Pixels of zero data weight left out of the prior measurement, with
       thresholds on either side of the measured sum (Prior measurement)
     - ``r3_input_validity``
     - none
   * - Prior rejected on each level
     - ``r3_prior_reject`` (L2), ``r2_two_level_prior_reject`` (L1),
       ``r3_prior_reject_one_level``, ``r1_found_reject_one_level`` (L0)
     - ``cov_lvl_prior_reject_l2``, ``cov_lvl_prior_reject_l1``,
       ``cov_lvl_prior_reject_l0``
   * - Thresholds scaled by the core count of an edge tile (DR7)
     - ``r3_prior_reject_1800``, ``r2_early_stop_edge_tile``
     - ``cov_lvl_prior_reject_edge_tile``
   * - Abort during a measurement or a coarse pass
     - ``r3_prior_reject_abort``, ``r2_abort_coarse_pass``
     - ``cov_lvl_abort_measure_pass``, ``cov_lvl_abort_coarse_pass``
   * - Divergence guard within one pass, on a level of two passes, by the
       update-sum test on L1 and L0 of multi-level jobs, and omega 1 for
       every later pass of the tile (DR5)
     - ``r3_guard_two_pass_level`` (L1), ``r3_guard_l0``,
       ``r1_guard_sums``, ``r3_guard``, ``r3_guard_sums_l1`` (L1),
       ``r3_guard_sums_l0`` and ``r3_guard_sums_l0_two_level`` (L0); the
       ``PASSES`` check compares the omega of every pass
     - ``cov_lvl_guard_level_of_two``, ``cov_lvl_guard_l0``
   * - Guard fired by a saturated flow value
     - ``r1_guard_saturation``, ``r3_guard_two_pass_level``
     - ``cov_lvl_guard_saturation``
   * - ``FLOW_SAT`` in the records of a pass that saturates in its last
       iteration, never at omega 1, and the guard firing on a pass that
       also meets the stop test (Record forming, Level schedule)
     - ``r3_flow_sat_records``
     - none
   * - Early stop on each level
     - ``r2_early_stop``, ``r2_early_stop_edge_tile`` (L2 and L1),
       ``r1_early_stop`` (L0)
     - ``cov_lvl_early_stop_l2``, ``cov_lvl_early_stop_l1``,
       ``cov_lvl_early_stop_l0``
   * - Update sums and a prior residual exactly on the stop (met at),
       guard (not exceeded) and reject (not exceeded) thresholds, and one
       below each, on a corner tile of one in-frame core pixel (Level
       schedule, Prior measurement)
     - ``r3_thresholds_exact``
     - none
   * - The same three thresholds met exactly, and missed one below, on a
       1080p tile whose ``n_l`` at L2 is 2,240 (Level schedule, Prior
       measurement)
     - ``hd_reject_thresh_exact``, ``hd_stop_thresh_exact``,
       ``hd_guard_thresh_exact`` in ``make test-hd``
     - none
   * - ``PASS_LIMIT`` set by a coarse level that runs out of passes while
       the finer levels stop early, fifteen passes at L2 and L1, and the
       guard threshold of an edge tile scaled by its core count (Flow
       record, Level schedule)
     - ``r3_schedule_limits``
     - none
   * - Fifteen L0 passes, the most a level runs, in one-tile jobs back to
       back, 65 passes since reset (Level schedule)
     - ``r1_pass_count``
     - none
   * - Row and last-row rules of the SOR update (DR8)
     - ``test-sor``; ``r1_top_rows_flow``; proof ``dof_sor`` for the order
       of row reads and writes only
     - none
   * - L0 record array handed over row by row to the loader's prior (DR1)
     - ``r1_prior_wready25``; ``dof_tmem_chk``; proof ``dof_recown``
     - ``cov_tmem_prior_during_drain``
   * - Drain overlapping the next tile's passes (DR9)
     - ``r1_prior_wready25``, ``r1_one_pass_wready5`` (one L0 pass a tile
       at 5% write-ready), ``hd_speed_wready50``
     - ``cov_out_drain_during_former``
   * - Read error on a multi-level tile
     - ``r3_read_error_three_level``, ``hd_read_error``; ``test-rdma``
     - ``cov_tile_read_error_multi_level``, ``cov_rdma_error_beat``
   * - Sixteen read bursts outstanding
     - ``test-rdma``; proof ``dof_rdma``
     - ``cov_rdma_all_bursts_outstanding``
   * - Check-stream rows ahead of loader rows, failed check beats and a check beat behind a stalled loader beat
     - ``test-rdma`` (``check_priority``, ``check_priority_stalled``, ``check_backpressure``); proof ``dof_rdma``
     - ``cov_rdma_check_error_beat``, ``cov_rdma_check_row_waits``, ``cov_rdma_check_behind_loader``
   * - Parameter sets and refused writes to a named set (DR4)
     - ``test-csr``; ``r1_queue_sets``
     - none
   * - Abort by tag, ignored abort, and an abort written around its job's
       completion with the next job queued (R3)
     - ``test-csr``; ``r1_abort_race``; ``r1_abort_completion_sweep``
     - none
   * - Tile memory size (DR3)
     - tile memory size check of ``make synth``
     - none
   * - Drain late at 50% write-ready after early stops on L2 and L1 (M3),
       or after a short coarse schedule
     - ``r3_early_stop_drain_wready50`` and
       ``r3_found_short_coarse_wready50`` time every L0 pass. Both fail the
       27,000-cycle limit and are listed among the known issues of the
       README, so ``make test`` runs and reports them but leaves them out of
       its count
     - none

Forward-backward check
======================

The cases of dv/tests/cases/forward_backward.json run in ``make test-top``.
Each compares every record and statistics word of its jobs with
dv/model/dof_fixed.py, the records of a check-stream read error included,
because that outcome depends only on which words failed. A job states the
outcomes of the check it was written for in its ``expect`` entry: the least
number of core records of each outcome in a tile (``check_outcomes``), the
least number of records near the core edges whose u or v lies in a band
and that take a given outcome (``flow_bands``), and the tiles whose check
stream reads a failed beat (``check_read_error_tiles``).
dv/model/gen_cases.py fails on the case when the model does not reach them.

The specification does not fix how a check window row is split into
bursts, so the check-stream read errors fail single 16-byte words instead
of bursts. The memory model answers SLVERR on the word (an ``RDERR_WORD``
line of a memory file) in as many reads as the job makes of it, one for
each tile whose check window holds it and one for each padded row whose
loader read takes it, and the model is given the word's two prior records
as failed in each of those tiles.

Every loader read-error case of ``make test-top`` without a containment
measurement fails words the same way (``r1_read_error``,
``r1_last_cycles_outcomes``, ``r2_max_frame``,
``r3_read_error_three_level``, ``r3_error_last_tile_queued``,
``r3_prior_from_error_tile``, ``r3_other_response_ids``,
``r3_found_mask_beat_two_rows``, ``r3_found_read_error_early_stop`` and
``r3_abort_after_read_error``), and so do the read-error phases of the
random scenarios. Every record of their read-error tiles is therefore
compared, whatever the split. The exception is the job of
``r3_abort_after_read_error``, which is aborted in the first pass of its
read-error tile and whose records are not compared. A case can fail a word
in the loader reads of one tile only (``only`` in the case file), which
keeps the case's failing tile where other tiles read the same word. The
memory then lets the reads of the tiles before it pass, because the loader
takes tiles in raster order. Such a word must not be read by a check stream,
whose reads are not ordered against the loader's. The containment cases fail
a whole burst. They compare the conf byte of their read-error tiles with the
model, and their containment measurement requires conf 0 and ``READ_ERR`` on
every record of those tiles.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature or hazard
     - Test or proof
     - Cover point
   * - The check on three-level jobs, 8-bit and 12-bit, with the mask, a
       prior off by 2 to 4 px in boxes, ``FB_CONF_CAP`` of 40 and 255, and
       other tolerances in parameter set 1
     - ``fb_three_level``
     - none
   * - The check on one-level (12-bit) and two-level (8-bit) jobs with the
       mask
     - ``fb_one_two_level``
     - none
   * - Two chained jobs on the occlusion sequence, the second reading the
       first job's records as its prior
     - ``fb_chained_occlusion``
     - none
   * - Corner tile whose backward positions leave the frame
     - ``fb_corner_outward``
     - none
   * - Prior records of conf 0 in bands at the frame edge and in a block,
       their pixels unchecked (statistics word 23)
     - ``fb_prior_conf0``
     - none
   * - Prior rejected in one tile and kept in the other, the rejected tile
       unchecked
     - ``fb_prior_rejected``
     - none
   * - Flow of 12 to 20 px in both directions near every core edge, taps
       up to 17 rows and columns away, and the large-flow rule past 16 px
       (FB3)
     - ``fb_large_flow_edges`` (one-level jobs on flat frames, so one pass
       keeps the prior's flow)
     - none
   * - Read error in the check stream on a prior row that the loader of a
       three-level job does not read, in one tile's window only (FB2):
       conf 0 and ``READ_ERR`` on the records that use the failed word,
       log code 9, ``LAST_STATUS`` bit 1, every other record bit-identical
     - ``fb_check_read_error`` (the job twice, every record of both runs
       against the model through the failed word, and the two runs against
       each other by the ``containment`` measurement with ``check_read``);
       ``hd_fb_read_error``
     - none
   * - Order of the outcomes (FB5): a failed check word under the taps of a
       tile whose prior was rejected leaves every pixel of the tile
       unchecked without ``READ_ERR`` and is still logged with code 9,
       while a failed word in the other tile gives the read-error outcome.
       Pixels whose flow is above 16 px and whose p lies left of the frame
       are unchecked, and those below 16 px occluded. A failed word that
       only large pixels would sample changes no record and is logged
     - ``fb_outcome_order``
     - none
   * - One tile whose guard fired and one at the pass limit, counted apart
       in statistics words 20 and 24 (FB4)
     - ``fb_guard_pass_limit``
     - none
   * - Abort with check bursts outstanding, in the drain of a one-tile job
       whose loader has finished and in the drain of the first of four
       tiles, followed by clean jobs
     - ``fb_abort_check_reads``
     - none
   * - Reset while a tile drains with check reads and record writes
       outstanding, a register read in the first cycle after it, and the
       check parameters back at their reset values
     - ``fb_reset_drain``
     - none
   * - The check without the prior is illegal, and a job with the prior
       and without the check sets no ``OCCLUDED`` and leaves statistics
       words 22 and 23 at zero
     - ``fb_illegal``
     - none
   * - A check job of odd width (233 x 72, three levels), whose output rows
       end in a half beat and whose last check beat of every window row
       holds one in-frame record
     - ``fb_odd_width``
     - none
   * - A last band of one core row (460 x 161, one level), whose 17-row
       check window lets two of its tiles share the ring, so the fetcher
       waits for the tile two back to end before it takes the third
     - ``fb_short_last_band``
     - none
   * - Each outcome of the check in the drain's pipeline
     - ``fb_three_level``, ``fb_corner_outward``, ``fb_large_flow_edges``,
       ``fb_prior_conf0``, ``fb_prior_rejected``, ``fb_check_read_error``
     - ``cov_out_fb_consistent``, ``cov_out_fb_occluded_test``,
       ``cov_out_fb_occluded_outside``, ``cov_out_fb_unchecked_large``,
       ``cov_out_fb_unchecked_conf0``, ``cov_out_fb_unchecked_rejected``,
       ``cov_out_fb_read_error``
   * - The check ring's fetch, fill, row release and tap reads, with
       failing beats, short and one-column edge tiles, abort and reset
     - ``test-fbring`` (three seeds of 22 checks, one per job or scenario,
       each seed comparing 2.3 to 2.6 million taps with the testbench's own
       prior array, about 40 s with its build); ``dof_fbring_chk`` in every
       top-level case
     - none
   * - The ring's coded entries, two per word: a prior u of -32768 read as
       -32767, conf 0 and failed beats told apart by v
     - ``test-fbring`` (one prior record in five has u of -32768 or -32767,
       or v of 0 or 1)
     - none
   * - No tap read, ``need_ready`` or ``tile_beats_done`` before the row
       is written, and no row overwritten while an output row still
       reaches it
     - proof ``dof_fbring``, one-step induction on frames of up to 64 rows
       (tasks ``ring`` and ``rows``, about 35 s each at JOBS=2)
     - ``cp_need_edge``, ``cp_tap_read`` (task ``cover``, 4 s)

A job with the check is held to the 27,000-cycle L0 pass limit only when
every AXI channel of its scenario is ready at least 70% of the time, and
its span average only to the port's peak. dv/model/gen_cases.py writes the
tags of such jobs to ``check_jobs.txt`` in the case folder, and
dv/model/measure_cases.py takes the lowest duty of the scenario's ``AXI``
lines.

Full-HD runs
------------

``make test-hd`` runs five 1080p three-level jobs with the check, each with
read latency up to 200 cycles. The first four read their prior from an
address, at 3/32 px of noise with 1% of their records at conf 0. The checked
job of ``hd_fb_context`` takes its prior from its camera's context.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Checks
   * - ``hd_fb_speed``
     - 70% ready on every channel: the frame within 6.0 million cycles,
       every L0 pass within 27,000, every record, the bytes read and
       written, and the span average below 6.4 GB/s (reported)
   * - ``hd_fb_early_stop``
     - as ``hd_fb_speed`` on a low-contrast texture with 3% noise, where
       every tile stops L2 and L1 after one pass and L0 after two (FB1)
   * - ``hd_fb_read50``
     - read address and data channels ready 50% of the time: the frame time
       and the span average reported, and every record equal to those of
       ``hd_fb_speed``
   * - ``hd_fb_read_error``
     - a failed check word in tile 4,3, every record against the model
       and against ``hd_fb_speed`` as in ``fb_check_read_error``
   * - ``hd_fb_context``
     - camera 2 restarts with a two-level job on set 1 (one L0 pass) that
       updates its context, and its next frame, 12-bit with the mask, runs
       the default schedule on set 3 with the check and the prior from the
       context. At 70% ready on every channel: the frame within 6.0 million
       cycles (``LAST_CYCLES``), every L0 pass of the checked job within
       27,000, every record of both jobs, statistics word 25, the context
       registers, the bytes read and written, and the span average below
       6.4 GB/s (reported)

Targets of the check
--------------------

``make test-fb`` runs dv/model/fb_targets.py, which measures the targets of
the check on the fixed-point model and the float64 model
(dv/model/dof_float.py) and fails when a figure misses its target. Each
sequence runs as two chained jobs of three levels. The first job runs on
frames t-2, t-1 and t, and its records, written by the fixed-point model,
are the prior of the second job on frames t-1, t and t+1, which both models
check against that same buffer.

The occlusion sequence (dv/model/gen_occlusion.py, 448x320, 12-bit) moves a
textured blob by (4, 2.5) px per frame over a textured background that
moves by (-0.5, 0.25) px, both sampled with ``map_coordinates``. A pixel of
frame t is visible in another frame when the layer it belongs to in t is
not covered there by the blob and its position there lies in the frame.
The translation, rotation and divergence sequences are those of
dv/tests/cases/accuracy.json with frame t-2 added. Every figure leaves out
the pixels within 4 px of the frame edge, and the figure of pixels visible
in all three frames also those within 4 px of a layer boundary in frame t.
The agreement counts the pixels that either model checked (outcome
consistent or occluded) and the share of them on which both models make
the same ``OCCLUDED`` decision.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Target
     - Fixed point
     - Float64
   * - Occlusion, visible in t and not in t-1, flagged (1,011 pixels)
     - at least 50%
     - 70.7%
     - 70.2%
   * - Occlusion, visible in t-1, t and t+1, flagged (130,819 pixels)
     - at most 2%
     - 0.80%
     - 0.80%
   * - Translation, flagged (135,780 pixels)
     - at most 2%
     - 0.21%
     - 0.21%
   * - Rotation, flagged
     - at most 2%
     - 0.04%
     - 0.04%
   * - Divergence, flagged
     - at most 2%
     - 0%
     - 0%
   * - Agreement of the ``OCCLUDED`` decision, occlusion, translation,
       rotation and divergence
     - at least 98%
     - 99.96%, 100%, 99.98%, 100%
     -

The script also prints, for information, the shares over the whole masks
of the occlusion sequence, frame edge and layer boundaries included (83.4%
and 1.11% on the fixed-point model). It took 24 s of processor time.

``make test-fb-rtl`` runs the same four sequences through the RTL with
dv/model/fb_rtl_targets.py. Each is written as a case of two chained jobs
(``fb_rtl_occlusion``, ``fb_rtl_translation``, ``fb_rtl_rotation`` and
``fb_rtl_divergence``), in which the second job reads the RTL's records of
the first as its prior. The script compares both jobs' records with the
fixed-point model and measures the figures above on the RTL's ``OCCLUDED``
flags. The float64 model checks the second job against the RTL's records
of the first job. A record does not tell an unchecked pixel from a
consistent one, so the agreement takes the pixels that the fixed-point
model or the float64 model checked. A figure that misses its target, a
record that differs and a case that does not run each fail the target. It
took 103 s of processor time (about 24 s to write the cases, 68 s of
simulation at 70% ready and read latency up to 16 cycles, and about 11 s to
measure), so ``make test`` leaves it out.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - RTL
     - Fixed point
     - Float64
   * - Occlusion, visible in t and not in t-1, flagged (1,011 pixels)
     - 70.7%
     - 70.7%
     - 70.2%
   * - Occlusion, visible in t-1, t and t+1, flagged (130,819 pixels)
     - 0.80%
     - 0.80%
     - 0.80%
   * - Translation, flagged (135,780 pixels)
     - 0.21%
     - 0.21%
     - 0.21%
   * - Rotation, flagged
     - 0.04%
     - 0.04%
     - 0.04%
   * - Divergence, flagged
     - 0%
     - 0%
     - 0%
   * - Agreement of the RTL's ``OCCLUDED`` decision with the float64
       model, occlusion, translation, rotation and divergence
     - 99.96%, 100%, 99.98%, 100%
     -
     -

Reference models
================

``make test-model`` runs dv/model/selftest.py, which checks the fixed-point
model (dv/model/dof_fixed.py) against scalar code written pixel by pixel
from the specification, checks the float64 model (dv/model/dof_float.py)
where it applies, and measures the accuracy targets. It prints one line per
check and fails when any check fails. The last run passed 503 checks with
none failed, in 2 min 44 s.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Feature
     - Check in dv/model/selftest.py
   * - SOR iteration, reciprocal, seed table, pyramid, warp and gradients
     - ``test_sor_scalar`` to ``test_gradients_scalar``, against scalar
       code or closed forms
   * - The check's outcomes on random, edge, unused-tap, large-flow and
       threshold pixels
     - ``test_check_random`` to ``test_check_threshold``, against the
       scalar check
   * - The order of the check's outcomes (FB5): a rejected tile before a
       failed tap, a failed tap before a conf-0 tap, large flow before p
       outside the frame
     - ``test_check_order``
   * - A tap's u of -32768 read as -32767 and its v read unchanged, in both
       models
     - ``test_check_lowest_u``, on flows found by search whose outcome
       depends on the reading
   * - Check stream beats, bursts, readers and traffic, and check jobs of
       one to three levels with rejection and read errors
     - ``test_check_window``, ``test_check_job``
   * - ``JOB_CTRL`` fields, the four parameter sets and the context
       registers
     - ``test_context_fields``
   * - Resolution: a hit, a miss on each of valid, width, height, flow
       stride and camera, the other sources, and the log entries of a miss
     - ``test_context_resolution``
   * - Legality of overlapping, touching and wrapping regions on both
       prior sources, regions at the top of the address space, and the
       check on every source
     - ``test_context_legality``
   * - Update at completion for every outcome, the update count,
       invalidation and an invalidation in the completion cycle
     - ``test_context_updates``
   * - Two cameras on four parameter sets: restarts, a hit with the check,
       a miss after a flow stride change, a write error, an illegal job and
       aborts before the legality decision
     - ``test_context_jobs``, each context job against the same job run
       with an address prior or without a prior
   * - Read errors by address in the loader and the check stream
     - ``test_failed_words``, against each tile's reads listed from the
       Tiling rules and the scalar check
   * - Agreement of the two models and the accuracy targets
     - ``test_check_float``, ``test_fixed_vs_float``, ``test_accuracy``

Read errors by address
----------------------

When the memory model fails chosen 16-byte words in every burst that reads
them, give the fixed-point model the same addresses through the
``failed_addrs`` argument of ``run_job``. Every tile whose loader reads
cover a failed word is a read-error tile and sees that word as zero. Every
tile whose check stream reads the word has the word's two prior records
failed for its own check. The result depends only on the addresses, never
on how rows are split into bursts, so every record of such a tile is
compared bit for bit. The burst-level arguments (``read_error_beats``,
``read_error_tiles`` and ``check_error_beats``) take the cases in which the
memory model fails a whole burst, and a word that fails in the reads of one
tile only, given as its beat with that tile as the only read-error tile.
They cannot be given together with ``failed_addrs``.

Per-camera prior contexts
=========================

The cases of dv/tests/cases/contexts.json run in ``make test-top``. The
generator keeps the four parameter sets, the queue, the error log and the
four contexts as the registers hold them, and resolves each job's prior
when the job leaves the queue, from every update and invalidation applied
up to that cycle. The model then runs a job with a context hit as the same
job with source address at the context's base, and a job with a miss as
the same job with source none. Every record of a context job is therefore
compared with the model's run of that job with an address prior or without
one. Every statistics record is compared whole, word 25 included, and
every register check after a wait for idle reads the six
registers of every context. Each job writes a buffer other than the one
its prior comes from, so no prior region overlaps its output region unless
the case asks for it.

The table gives the processor time of each case on the simulator of ``make
test-top`` (seed 1), with the generator's wall time for it in parentheses.
With two cases at a time, the seven cases took 93 s of wall time (120 s of
processor time) to simulate and 13 s to write.

.. list-table::
   :header-rows: 1
   :widths: 22 64 14

   * - Case
     - Checks
     - Time (s)
   * - ``ctx_four_streams``
     - Four cameras on the four parameter sets in four geometries (64x48 to
       240x96), one to three levels, 8-bit and 12-bit, the mask on camera 1
       and the check on cameras 2 and 3. Three jobs per camera are pushed
       round robin, so the queue holds jobs of every camera. Restarts, an
       address prior, a context miss with the check after reset, and
       context hits, two of them with bit 17 set beside the context source.
     - 25 (6)
   * - ``ctx_geometry_change``
     - Camera 1 moves from 96x64 to 80x40 on its own set while jobs of the
       other three cameras run or wait in the queue (PC1). A write to set 3,
       which a queued job names, is refused and logged with code 5 in the
       same state. Camera 1's first 80x40 job misses and its second hits,
       while the other cameras hit throughout. Camera 2 then keeps its size
       on a flow stride 64 bytes wider, and again misses once and then hits.
     - 23 (4)
   * - ``ctx_restart_check``
     - A restart (source none, update, check off). The check with source
       none is illegal (``LAST_STATUS`` bit 5, code 7, ``LAST_CYCLES`` 10),
       and its update leaves the context invalid. The check with a context
       miss is legal, leaves every pixel unchecked and counted in word 23,
       sets ``LAST_STATUS`` bit 6 and no tile flag, and logs code 10 with
       the camera (PC2). Then the check with a hit, a miss on an illegal
       job (code 10 logged before code 7), and a miss without the update,
       which leaves the context at its reset value.
     - 7 (2)
   * - ``ctx_invalidate_timing``
     - ``CTX_INVALIDATE`` before a job of camera 0 (first of the other
       cameras, then of camera 0), 300 cycles and one cycle before its
       completion, in its completion cycle, and in the start and resolution
       cycles of the next job of camera 0, which waits in the queue behind
       it (PC3). ``RELEASE_INVALIDATE`` places each write (Top-level
       testbench, Scenario player), and the case fails when a write misses
       its cycle.
     - 20 (3)
   * - ``ctx_errors``
     - A write error, a write timeout and an abort with reads outstanding
       on jobs of camera 0, each beside a job of camera 1. Camera 0's next
       context job misses, and every record of camera 1's jobs matches the
       model's error-free run.
     - 20 (4)
   * - ``ctx_flush_reset``
     - A flush with jobs of cameras 1 to 3 queued behind a held job of
       camera 0 leaves every context as it was. A reset between jobs clears
       the contexts, a context register read presented in the first cycle
       after the reset is accepted in that cycle (``FIRST_ACCESS``), and
       every camera misses once and then hits.
     - 16 (3)
   * - ``ctx_regions``
     - On the address source and on the context source: a prior region
       that overlaps the output by one row is illegal, an output that
       starts where the prior region ends is legal, a region past the top
       of the address space is illegal (the prior region for the address
       source, the output region for the context source) and regions that
       end exactly at 2^40 are legal (PC4). A job with source none whose
       output passes the top is illegal.
     - 10 (2)

``make test-hd`` runs ``hd_fb_context`` (section Full-HD runs). Its last
run met both figures at 70% ready. The checked job took 4,775,717 cycles
(``LAST_CYCLES``, limit 6.0 million), its longest of 126 L0 passes took
26,499 cycles (limit 27,000), its bytes read and written were exactly those
of the specification, and its span average was 5.25 GB/s. The case took
204 s of processor time to simulate and 137 s to write.
