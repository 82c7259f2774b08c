=============
Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it
and reported the faults they could show. A second review of the plan added
three more cases. The table keeps each finding, its severity, the fix now
in the specification, and the test or run that covers it. A covering test
that does not exist yet is marked as such. The test names are those of
``make test`` unless another target is named.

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
     - The frame reader fills the gradient line buffer ahead of the solver
       and the window is prefilled while the previous pass drains. The
       fused L0 pass is budgeted at about 26,300 cycles.
     - ``r1_1080p`` measures every L0 pass against 27,000 cycles (a known
       issue on one-level jobs, see the README). The case with vertical flow
       near 16 px needs the warp (not built yet).
   * - DR3
     - Tile memory came to 1.48 MB with about 1.6 MB including line
       buffers, against about 1.2 MB.
     - high
     - L0 gradients are recomputed in every L0 pass, the gradient array
       holds one L1 tile, and masks have their own arrays. Tile memory is
       about 9.6 Mbit plus about 0.9 Mbit of line buffers.
     - ``make synth`` memory report (not run yet).
   * - DR4
     - Parameters latched at job start were taken by whichever job started
       next, so a queued job could run with another job's strides, or start
       between two parameter writes with a mixed set.
     - high
     - Two parameter sets. Each job names one, the set is copied into the
       shadow registers at job start, and a write to a set that a queued or
       running job names is refused with SLVERR and logged.
     - ``r1_queue_sets`` (queued jobs on alternating sets and geometries, a
       refused write, a write right after a job start); the ``dof_csr`` unit
       test places a write exactly in the job-start cycle.
   * - DR5
     - The divergence guard compared the sums of successive passes, so on
       levels of two passes it fired only after the last pass and never
       lowered omega where the output is made.
     - high
     - The guard compares the update sums of iterations 4 and 8 within one
       pass, and also fires on a saturated flow value. A fired tile runs
       every remaining pass at omega 1.
     - Directed divergence case (not built yet; the guard belongs to the
       third release).
   * - DR6
     - A corner tile with flow pointing out of the frame took warp samples
       from replicated border pixels and counted them as valid.
     - medium
     - A warp tap outside the frame is invalid like one outside the window.
       The tile descriptor carries in-frame bounds per level.
     - Corner tile with outward flow (not built yet; needs the warp).
   * - DR7
     - Early stop, divergence and prior rejection used one threshold per
       tile, so small edge tiles stopped looser and kept priors that
       interior tiles rejected.
     - medium
     - Thresholds are per pixel and are multiplied by the tile's in-frame
       core pixel count at the level.
     - ``r3_prior_reject_1800``, a one-level frame 1800 wide whose scene-cut
       prior every tile rejects, the narrow last column included. Early stop
       on a short edge tile needs the multi-level scheduler (not built
       yet).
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
     - 1080p three-level speed run at 50% write-ready (not built yet; needs
       the pyramid).
   * - DR10
     - It' overflowed a 16-bit field at a full-contrast edge moving 4 to 16
       px, and the 64-bit gradient word had no room for it.
     - medium
     - The warp window bounds the displacement to 16 px at L0, It' is
       saturated to 15 bits, and the gradient word is 70 bits.
     - Full-contrast edge moving 16 px (not built yet; needs the warp).
   * - R1
     - With 1% isolated masked pixels, decimating the mask as a one-bit flag
       and zeroing the weight on any flagged footprint sample leaves about
       99% of L2 and 56% of L1 without a data term.
     - high
     - Each coarse sample is a normalized Gaussian of its valid taps and is
       flagged only when less than half of the kernel weight was valid.
     - ``r3_robustness`` in dv/tests/cases/later.json, three levels with 1%
       masked pixels, noise and a gain ramp (not runnable yet; needs the
       pyramid).
   * - R2
     - Mask and saturation flags did not follow warped samples, so a
       defective pixel fetched through a displaced tap kept full data
       weight.
     - medium
     - Each frame sample carries its own flag, and a compensated sample is
       invalid when any bilinear tap with non-zero weight is flagged.
     - ``r3_moving_defects`` in dv/tests/cases/later.json, a three-level
       job with isolated masked pixels and an 8 px shift (not runnable yet;
       needs the warp).
   * - R3
     - An abort written while its job was completing acted on the next
       queued job and threw away a whole frame.
     - high
     - The abort names a job tag and acts only on a running job with that
       tag. Tags are unique among queued and running jobs. An ignored abort
       is logged and raises its own interrupt bit.
     - ``test-csr`` (abort matched, ignored, and in the completion cycle);
       ``r1_abort_race`` at the top level.
