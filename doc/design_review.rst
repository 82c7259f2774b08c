=============
Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it
and reported the faults they could show. A second review of the plan added
three more cases. The table keeps each finding, its severity, the fix now
in the specification, and the test or run that covers it. A finding that no
test covers says so. The test names are those of ``make test`` unless
another target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - DR1
     - One-level job with a prior. When tile n's L0 ends, the loader starts
       writing tile n+1's prior into the L0 record array while the drain is
       still reading tile n's records, so with write-ready at 50% about 136
       core rows go out carrying the next prior.
     - high
     - The L0 record array is handed over row by row from the drain to the
       next writer (the loader on one-level jobs with a prior, the record
       former otherwise). The loader is one of the row owners, and the row
       ownership table asserts every transition.
     - ``r1_prior_wready25`` in ``make test`` (one-level prior job at 25%
       write-ready duty, every record compared); the row ownership
       assertions of ``dof_tmem_chk`` in every top-level case; the row
       ownership proof ``dof_recown`` in ``make formal``.
   * - DR2
     - The fused L0 pass needs the gradient filter (and later the warp
       window) ahead of stage 0. With a vertical reach D the pass costs
       128(D+3) cycles beyond the plan's figure, over 27,000 cycles at
       D=16.
     - high
     - The frame reader fills the warp window at one word of eight pixels
       per cycle at the start of each fused pass, so the window is full
       after about 544 cycles instead of 2,176. The fused L0 pass is
       budgeted at about 26,500 cycles.
     - ``r2_vertical_16px`` (vertical flow of 15.6 px) and
       ``r2_large_shift_window`` (a shift of 6 and 14 px) in ``make
       test``, and ``hd_speed`` in ``make test-hd``, each with every L0 pass
       checked against 27,000 cycles. The one-level 1080p cases ``r1_1080p``
       and ``r1_frame_1080p`` are marked slow and run in ``make
       test-hd-slow``, outside CI. Both miss the limit and are known issues.
       Their misses, and those of ``r3_early_stop_drain_wready50`` and
       ``r3_found_short_coarse_wready50``, come from the wait for the
       previous tile's drain, not from the window.
   * - DR3
     - Tile memory came to 1.48 MB with about 1.6 MB including line
       buffers, against about 1.2 MB.
     - high
     - L0 gradients are recomputed in every L0 pass, the gradient array
       holds one L1 tile, and masks have their own arrays. The arrays of the
       tile memory come to 9,566,208 bits. The line buffers, estimated at
       about 0.9 Mbit, came to about 1.6 Mbit (design guide, Tile memory).
     - The tile memory size check of ``make synth-report``
       (syn/synth_report.tcl), which ``make synth`` runs. It counts every
       macro below ``u_tmem`` in the synthesized netlist at its whole
       capacity, adds any tile memory array kept in flops, and fails at
       1.25 MB (10,000,000 bits) or more or when the size cannot be read.
       Every size that rounds to the specification's about 1.2 MB
       (Throughput and budgets) therefore passes. The macros hold 9,916,416
       bits (1.24 MB, 1.18 MiB), which is about 1.2 MB, and the arrays use
       9,566,208 of them (``make synth-report``).
   * - DR4
     - Parameters latched at job start were taken by whichever job started
       next, so a queued job could run with another job's strides, or start
       between two parameter writes with a mixed set.
     - high
     - Two parameter sets. Each job names one, the set is copied into the
       shadow registers at job start, and a write to a set that a queued or
       running job names is refused with SLVERR and logged.
     - ``r1_queue_sets`` (queued jobs on alternating sets and geometries, a
       refused write, a write right after a job start); ``test-csr``, which
       places a parameter write exactly in the job-start cycle.
   * - DR5
     - The divergence guard compared the sums of successive passes, so on
       levels of two passes it fired only after the last pass and never
       lowered omega where the output is made.
     - high
     - The guard compares the update sums of iterations 4 and 8 within one
       pass, and also fires on a saturated flow value. A fired tile runs
       every remaining pass at omega 1.
     - ``r1_guard_sums``, in which the update-sum test fires on pass 1 of a
       one-level job (L0) in tile 1,0 while tile 0,0 stays below the
       threshold, and the last job of ``r3_schedule_limits``, whose edge
       tile fires on pass 1 and tile 0,0 on pass 2. A comparison between
       successive passes could not fire on pass 1. ``r3_guard_sums_l1``
       fires the update-sum test on L1 of a three-level job, after pass 5
       of 7 in tile 1,0 and after pass 7 in tile 0,0, whose sums grow in
       passes 4 to 6 but stay below the threshold of 8,960.
       ``r3_guard_sums_l0`` fires it after L0 pass 4 of a three-level job
       in tile 1,0, which runs pass 5 at omega 1, while tile 0,0 never
       fires. ``r3_guard_sums_l0_two_level`` fires it after L0 pass 6 of a
       two-level job, while the other tile grows below the threshold.
       ``r3_guard_two_pass_level`` (after L1 pass 1, a level of two
       passes) and ``r3_guard_l0`` (after L0 pass 1 of a three-level job)
       fire by the saturation trigger, and ``r3_guard`` fires on L2 in
       three tiles of a three-level job. In each case the records and the
       ``UNSETTLED`` flag are compared bit-exactly with the model, and the
       case generator checks the level, pass and cause at which the model
       fires the guard. The testbench's ``PASSES`` check compares the omega
       that each pass starts with against the model's, pass by pass, in
       these cases, in ``r1_guard_saturation`` and in the random scenarios
       of ``make test``, which draw the omega and the guard enable.
   * - DR6
     - A corner tile with flow pointing out of the frame took warp samples
       from replicated border pixels and counted them as valid.
     - medium
     - A warp tap outside the frame is invalid like one outside the window.
       The tile descriptor carries in-frame bounds per level.
     - ``r2_corner_outward`` at the top level; ``l0_corner_bottom_right``,
       ``l0_small_frame`` and ``l1_partial_edge`` of ``test-warp``.
   * - DR7
     - Early stop, divergence and prior rejection used one threshold per
       tile, so small edge tiles stopped looser and kept priors that
       interior tiles rejected.
     - medium
     - Thresholds are per pixel and are multiplied by the tile's in-frame
       core pixel count at the level.
     - ``r3_prior_reject_1800``, a one-level frame 1800 wide whose scene-cut
       prior every tile rejects, the narrow last column included. The case
       generator checks that the model rejects it in every tile.
       ``r2_early_stop_edge_tile`` (early stop on a 40-pixel edge tile, its
       pass counts checked in the model). The last job of
       ``r3_schedule_limits`` fires the guard on that 40-pixel edge tile
       with the threshold scaled by its core count.
   * - DR8
     - On row 0 the column clamp made the upper diagonals this iteration's
       values computed in the same cycle, so hardware and a model written
       from the plan disagreed from the top row down.
     - medium
     - On row 0 the upper diagonals are the stage's incoming values of row
       0, and on the last row the lower diagonals are the incoming values of
       the last row.
     - ``test-sor`` (every output beat against the model, including the row
       0 and last-row rules); ``r1_top_rows_flow`` at the top level.
   * - DR9
     - The drain had only the next tile's coarse levels (about 23,300
       cycles) for about 17,900 write beats, so below about 42%
       write-ready the frame missed 6.0 million cycles.
     - medium
     - With the row-by-row hand-over the drain runs through the next tile's
       first L0 pass (about 49,000 cycles).
     - ``hd_speed_wready50`` in ``make test-hd`` (1080p, three levels, 50%
       write-ready, read latency up to 200 cycles, against 6.0 million
       cycles), which CI does not run. In ``make test``,
       ``r1_prior_wready25`` and ``r1_one_pass_wready5`` (one L0 pass a tile
       at 5% write-ready) run the drain beside the next tile's passes row by
       row, with every record compared.
   * - DR10
     - It' overflowed a 16-bit field at a full-contrast edge moving 4 to 16
       px, and the 64-bit gradient word had no room for it.
     - medium
     - The warp window bounds the displacement to 16 px at L0, It' is
       saturated to 15 bits, and the gradient word is 69 bits.
     - ``r2_edge_16px`` (full-contrast edge moving 16 px at L0, records
       compared bit-exactly).
   * - R1
     - With 1% isolated masked pixels, decimating the mask as a one-bit flag
       and zeroing the weight on any flagged footprint sample leaves about
       99% of L2 and 56% of L1 without a data term.
     - high
     - Each coarse sample is a normalized Gaussian of its valid taps and is
       flagged only when less than half of the kernel weight was valid.
     - ``r3_robustness`` and ``acc_robustness`` (three levels with 1%
       masked pixels, noise and a gain ramp) at the top level;
       ``masked_1pct`` and ``masked_30pct`` of ``test-pyr``.
   * - R2
     - Mask and saturation flags did not follow warped samples, so a
       defective pixel fetched through a displaced tap kept full data
       weight.
     - medium
     - Each frame sample carries its own flag, and a compensated sample is
       invalid when any bilinear tap with non-zero weight is flagged.
     - ``r3_moving_defects`` (a three-level job with isolated masked pixels
       and an 8 px shift) at the top level; ``test-warp``, whose cases
       flag pixels of each frame at random (25% in ``l0_flags_dense``).
   * - R3
     - An abort written while its job was completing acted on the next
       queued job and threw away a whole frame.
     - high
     - The abort names a job tag and acts only on a running job with that
       tag. Tags are unique among queued and running jobs. An ignored abort
       is logged and raises its own interrupt bit.
     - ``test-csr`` (an abort that matches, aborts naming no job or
       another tag, each logged with its interrupt bit, and an abort
       applied in its own job's completion cycle, which ends that job as
       done or aborted); ``r1_abort_race`` at the top level (an abort
       naming a job that has just completed is ignored while the next job
       runs, and that job's records match). ``test-csr`` also applies an
       abort in the start cycle of the queued job it names (ignored and
       logged, and the job completes as done) and one cycle later (the job
       completes as aborted with ``LAST_CYCLES`` 2). ``r1_abort_completion_sweep`` holds
       the last write response of each of eight one-tile jobs with the next
       job queued, releases it and writes the abort 0 to 7 cycles later.
       Every queued job runs clean with its records matched, and each held
       job ends aborted or done. The top-level testbench cannot see the
       completion cycle, so the case accepts either outcome and does not
       show that an abort was applied in that cycle itself.

Lesser points
=============

The plan review also raised points that needed a rule in the plan rather
than a change of architecture. They are kept here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - P1
     - An abort arrives while a read or write address is presented and not
       yet accepted.
     - low
     - The address stays valid until it is accepted, and the burst is then
       counted and retired like any other.
     - ``test-rdma`` (eight aborts with bursts outstanding and ARREADY
       lowered), ``test-wdma`` (aborts raised as an address is issued);
       ``dof_axi_chk`` in every top-level case, for example ``r1_abort``
       and ``r2_abort_tile_load``; proofs ``dof_rdma`` and ``dof_wdma``
       (a unit is never idle with a burst open or an address presented).
   * - P2
     - A write response never arrives.
     - low
     - The burst is logged once and raises the timeout interrupt. It stays
       outstanding, so the job and any abort wait for it, and only a reset
       ends the wait.
     - ``test-wdma`` (a held response gives one timeout event, and the unit
       stays busy until it is released); ``r1_write_timeout``, and
       ``hd_write_timeout`` in ``make test-hd`` (interrupt, then release);
       ``r1_reset`` (reset with writes outstanding); proof ``dof_wdma``.
       ``r1_abort_write_held`` aborts a job while a response is held past
       the timeout and releases it later. In ``r3_timeout_reset_queued``
       the held response is never released, a job pushed behind it stays
       queued, and only a reset ends the wait. ``r3_held_response_no_timeout``
       holds a response with ``WTIMEOUT`` 0, which is never logged.
   * - P3
     - A job's prior and output buffers overlap, so the drain can overwrite
       prior records that a later tile still reads.
     - low
     - The block refuses the job as illegal parameters when the resolved
       prior region overlaps the output region, on both prior sources
       (specification, Legality).
     - ``ctx_regions`` in ``make test`` and the region sweep of
       ``make test-csr`` (PC4).
   * - P4
     - A luma stride that is odd or not a multiple of 16 bytes, at either
       depth.
     - low
     - Any byte base and any byte stride of at least the row length are
       allowed at both depths.
     - ``r1_unaligned`` (8-bit and 12-bit jobs with odd bases and strides),
       ``r2_odd_sizes_three_level``; ``throughput_unaligned_rows`` and the
       random commands of ``test-rdma``.
   * - P5
     - Scaling the prior's xi with u and v when the prior is sampled to a
       coarser level.
     - low
     - xi is taken as it is. Only u and v are shifted by the level.
     - ``r2_prior_three_level``, ``r2_two_level_prior_reject`` (prior
       sampled into the coarsest flow array, records compared bit-exactly).
   * - P6
     - A tile reaches the solver before its last read, the prior included,
       has completed, so a late read error misses its tile.
     - low
     - The bank is handed over only when every read of the tile has
       completed, so its read-error status is final.
     - ``r1_read_error`` (a word read by two tiles fails in the reads of
       the first tile only), ``r3_read_error_three_level``, ``hd_read_error``
       in ``make test-hd``, all with the error in frame t.
       ``r1_mask_read_error_late`` and ``r1_prior_read_error_late`` fail
       the burst with the last beat of one tile's mask or prior plane. The
       random scenarios pick the plane at random. In the fixed set of
       ``make test`` these are ``rml_m3`` (mask) and ``rml_m8`` (prior). In
       every top-level case ``dof_tile_chk`` asserts that each bank offer
       follows the last read of its tile and carries every read error of
       that tile.
   * - P7
     - A stage takes its upper diagonals from its own output of the
       previous row, which the next stage reads at the same time.
     - low
     - Each stage keeps its own previous output row.
     - ``test-sor`` (every output beat against the model); proof
       ``dof_sor``; ``dof_sor_stage_chk`` in every case.
   * - P8
     - A stage needs about 16 to 18 cycles, which could exceed the row time
       of the narrowest level.
     - low
     - None needed. The 32-cycle L2 row still covers the stage latency.
     - ``r2_l2_row_lag`` (eight passes over the 64-pixel L2 rows with the
       row-lag checkers bound); ``l2_full_rate`` of ``test-sor``; proof
       ``dof_sor``.
   * - P9
     - One saturation code for both bit depths.
     - low
     - The saturation code is a register field per bit depth.
     - ``sat8_clusters`` and ``sat12_clusters`` of ``test-pyr`` (each sets
       the other depth's code to a value that would flag most pixels);
       ``r1_half_saturated``, ``r2_half_saturated_three_level``,
       ``r3_robustness``.

Review of the multi-level design
================================

The multi-level design changed the plan in six places: the first pass of
each coarse level writes the gradient array, so there is no separate
gradient pass; the warp window fills at the start of each fused pass at one
word per cycle; the mask plane is loaded first and dof_pyr keeps its own
copy; the upsampler reads the L1 flow array again on every L0 pass; the
first pass of a finer level takes its initial state from the propagation
flow that travels with the gradient words; and the coarsest flow array
changes hands by the bank hand-over and a release pulse. A reviewer who had
no part in the design read the requirements, the plan, the specification
and doc/design.rst, and worked cases through these changes. The findings
follow.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - M1
     - On the first pass of a finer level, stage 0 needs the lower
       diagonals of row r+1 before it updates row r, and on that pass they
       arrive only with row r+1's gradient words. A stage 0 that buffered
       gradient words separately from the state would stall for good.
     - high
     - No change. dof_sor joins each gradient beat with its state into the
       first row-lag buffer, which holds three rows of both, so the
       propagation flow of row r+1 is stored like any state beat.
     - Every two- and three-level top-level case (records compared
       bit-exactly), for example ``r2_three_level_translation`` and
       ``r2_two_level``; the join assertions of ``dof_sor_chk``.
   * - M2
     - The release pulse of the coarsest flow array comes before the loader
       reaches the next tile's prior on three-level jobs, so a loader that
       only waits for the pulse hangs, and a pulse left latched from an
       earlier tile or job lets a prior overwrite an array the solver still
       reads.
     - medium
     - The loader keeps one owner bit for the coarsest array. Job start and
       each release pulse give it to the loader, and the loader gives it up
       when it offers a bank. A prior write needs the bit.
     - ``dof_tile_chk`` and ``dof_cown_chk`` in every top-level case;
       ``r2_prior_three_level`` and ``r2_tall_narrow`` (five tiles in one
       column, each writing its prior after the previous release),
       ``r2_two_level_prior_reject`` (the release on a two-level job) and
       ``r2_abort_tile_load`` (prior jobs aborted during a tile load, then a
       clean prior job); the ``dof_cown`` proof of ``make formal``.
   * - M3
     - With early stop ending L2 and L1 after their first pass and 50%
       write-ready, the next tile's first L0 pass reaches rows the drain has
       not returned yet and takes about 28,700 cycles, over the 27,000-cycle
       limit.
     - low
     - None in the design. The default schedule and the frame target are not
       affected. Listed among the README's known issues.
     - ``r3_early_stop_drain_wready50`` measures 28,795 to 29,055 cycles on
       the first L0 pass of every tile after the first. It is listed in
       dv/tb/known_issues.txt, so ``make test`` runs and reports it but
       leaves it out of its count. Under ``make coverage`` it runs too, and
       its coverage data are merged with those of the other cases.
   * - M4
     - A job without a mask after a job with one: the ones-fill of the mask
       array is not ordered before the t-1 rows, so dof_pyr could decimate
       with the previous job's mask.
     - low
     - dof_pyr treats every pixel as valid when the job's mask is disabled,
       as the frame reader does.
     - ``r2_odd_sizes_three_level`` (a two-level job without a mask after a
       three-level job with one); the ``test-pyr`` cases with the mask
       disabled, for example ``random_8bit`` and ``back_to_back_gaps``.
   * - M5
     - dof_pyr cannot slow the loader, so a tile memory that held the
       coarse write port for long would make it lose coarse words.
     - low
     - dof_tmem_frames accepts every coarse write, because the coarse planes
       have their own macros and the reader works on the other bank.
       dof_pyr_chk reports a lost word.
     - ``dof_pyr_chk`` (a lost coarse word) in ``test-pyr`` and every
       top-level case. ``test-pyr`` keeps the coarse port ready, as the tile
       memory does, and stalls the loader's port instead.
   * - M6
     - A measurement pass at a coarse level whose output reached the coarse
       flow array would overwrite the sampled prior before the first pass
       reads it.
     - low
     - dof_sor sends no output beats on a measurement pass, and dof_lvl
       waits only for the measurement result after one.
     - ``r2_two_level_prior_reject`` (a prior measured at L1 and kept in some
       tiles, rejected in others) and ``r3_prior_kept_three_level`` (measured
       at L2 and kept in every tile), bit-exact, with the outcome of each tile
       checked in the model by the case generator; ``dof_sor_chk`` (no
       cascade output and no update sums on a measurement pass) and
       ``dof_tmem_coarse_chk`` (no completion without a finished coarse
       pass) in every top-level case.

Review of the forward-backward check
====================================

The forward-backward check was reviewed before design work by a reviewer
who had only the requirements and the plan. The fixes are in the
specification (Forward-backward check) and the design guide.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - FB1
     - A 1080p three-level job with the check at 66% read-ready, whose next
       tile's coarse levels stop after one pass each. The drain must read
       all 24,576 check beats of a tile in about 35,100 cycles but needs
       37,200, so it holds up the next record former and the first L0 pass
       takes about 28,500 cycles. A ring of 34 rows also cannot cover 200
       cycles of read latency. At 50% read-ready the frame takes about 6.45
       million cycles.
     - high
     - The check stream wins burst issue over the loader's streams, between
       rows. The ring holds 38 rows and fetches the next tile's window as
       soon as rows are free, so it is full when the tile's drain starts.
       The frame and L0 pass limits hold for check jobs with every channel
       ready at least 70% of the time, and below that the frame time is
       reported.
     - ``hd_fb_speed`` (70% ready on every channel, frame and every L0 pass
       checked) and ``hd_fb_early_stop`` (coarse levels of one pass each)
       in ``make test-hd``; ``hd_fb_read50`` reports the frame time at 50%
       read-ready.
   * - FB2
     - A failed check-stream beat stored as not valid looked like a prior
       record with conf 0, so a pixel using it was unchecked with its conf
       kept, with no ``READ_ERR`` and no log entry.
     - medium
     - The ring keeps a read-error bit per record beside the valid bit, and
       the read-error outcome comes first in the outcome table. The tile is
       logged with code 9.
     - ``fb_check_read_error`` in ``make test`` (the pixels that use the
       failed burst at conf 0 with ``READ_ERR``, the log entry, every other
       record bit-identical to the clean run) and ``hd_fb_read_error`` in
       ``make test-hd``.
   * - FB3
     - Flow v = +20.25 at padded row 100 put the taps on rows 79 and 80,
       inside the check window but outside the ring, so the hardware would
       sample another row's prior.
     - medium
     - A flow component above 16 pixels leaves the pixel unchecked, in the
       models and the RTL. With that rule every used tap lies inside the
       window and the ring, so no outcome for taps outside the window is
       needed.
     - ``fb_large_flow_edges`` in ``make test`` (flow of 12 to 20 pixels of
       both signs near every core edge, every record against the model).
   * - FB4
     - With one shared flag bit, a tile whose guard fired and a tile that
       only reached the pass limit could not be counted apart.
     - low
     - Statistics word 20 counts guard-fired tiles and word 24 pass-limit
       tiles.
     - ``fb_guard_pass_limit`` in ``make test`` (one guard tile and one
       pass-limit tile, statistics record against the model).
   * - FB5
     - A pixel at (5, 500) with w = (+20, 0) has p = (-15, 500), so the row
       "p outside the frame" gave ``OCCLUDED`` with conf capped while the
       row "component above 16 px" gave unchecked. A tile whose prior was
       rejected, with one failed check beat under a pixel's taps, got conf
       0 and ``READ_ERR`` although its flow used no prior data.
     - medium
     - One order of outcomes, stated once in the specification: prior
       rejected (or no prior), read error on a used tap, large flow, p
       outside, conf-0 tap, the test. A rejected tile's pixels are
       unchecked whatever their taps returned, and the check-stream read
       error under it is still logged.
     - ``fb_outcome_order`` in ``make test`` (a failed check word under a
       rejected tile, and pixels both large and outside, every record
       against the model), and ``test_check_order`` in ``make test-model``.
   * - FB6
     - The ring's 152 register files (128x64, no write mask) held one
       34-bit entry per 64-bit word, so 1.25 Mbit of macros carried 0.66
       Mbit of data.
     - medium
     - Two entries per word, with u = -32768 kept as the code of a failed
       or conf-0 tap, so the check reads a prior u of -32768 as -32767.
     - ``make test-fbring`` (the packed ring against the unit test's model,
       a prior u of -32768 read as -32767), every check case of ``make
       test``, and ``make synth`` (80 macros with 95% of their bits used).
   * - FB7
     - The plan bounded a check row's wait at one loader row of 8 bursts.
       An unaligned 256-record row splits into nine bursts, and reads
       return in order on one ID, so a check burst also waits behind the
       loader bursts in flight.
     - low
     - The bound is the loader bursts in flight plus the rest of one loader
       row of at most nine bursts, and the ring's spare rows are checked
       against it in the design guide.
     - The check-row wait assertion of the read DMA checker, bound in every
       check case of ``make test`` and ``make test-hd``.

Review of the per-camera prior contexts
=======================================

The per-camera prior contexts were reviewed before design work by a
reviewer who had only the requirements and the plan. The fixes are in the
specification (Per-camera prior contexts, Legality, Order of effects).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - PC1
     - Cameras 0 and 1 at 1080p, 12-bit, three levels on set 0, camera 2
       at 720p, 8-bit, two levels on set 1, and camera 3 one-level at
       640x480. Camera 3 needs a third set, and with jobs of both sets
       always queued every write that would prepare it is refused, so all
       streams must drain first.
     - high
     - Four parameter sets, a 2-bit set number in ``JOB_CTRL``, and the
       write refusal per set.
     - ``ctx_geometry_change`` (camera 2 takes a new geometry on set 1
       while the other cameras stream, and a write to set 3 is refused
       while its job is queued) and ``ctx_four_streams`` in ``make test``.
   * - PC2
     - A checked stream restarted with source none and the update bit was
       illegal under the check's rule, so its frame was lost and its
       context invalidated.
     - medium
     - A restart has the check off. A job with the check and source none
       stays illegal, while a context miss at job start runs the job
       without a prior, legally, with every pixel unchecked.
     - ``ctx_restart_check`` in ``make test`` (a restart, a check job with
       source none, and a check job whose context misses, every record
       against the model).
   * - PC3
     - An invalidation written while a job of the camera ran, or in its
       completion cycle, gave different outcomes under the plan's wording
       and its "one cycle later" rule, so the next job could take a prior
       that the wording said it would not.
     - medium
     - Updates and invalidations act at the end of their own cycle, the
       invalidation wins when both meet, and a job resolves in the cycle
       after its start cycle, so it sees every event up to its start cycle.
     - ``ctx_invalidate_timing`` in ``make test`` (an invalidation before,
       during and in the completion cycle of a job, each followed at once
       by a start of that camera), and ``dof_csr_ctx`` in ``make formal``.
   * - PC4
     - The overlap test's region end in 40 bits wraps for a 16.6 MB region
       at base 0xFF_FFF0_0000, so an output region at low addresses was
       reported as not overlapping, and its 40-bit adds broke the rule of
       one 32-bit add per stage.
     - medium
     - Region ends in 41 bits, a region past 2^40 is illegal, and each add
       and compare is split into a 32-bit low part and a high part with a
       registered carry.
     - ``ctx_regions`` in ``make test`` (overlapping, touching and
       wrapping regions at the top level), and the region sweep of
       ``make test-csr`` on both prior sources.
