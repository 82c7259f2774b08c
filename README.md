# Dandiya-OFE

Dandiya-OFE is a dense optical flow engine written in SystemVerilog. It takes
three consecutive luma frames (t-1, t, t+1) from memory and writes one 64-bit
record per pixel with the flow (u, v), the luminance change xi, an 8-bit
confidence and flags. It solves a Horn-Schunck problem with the luminance
term of "A Design for the 178-MHz WXGA 30-fps Optical Flow Processor Based on
the HOE Algorithm", on a three-level pyramid with motion compensation, on
224x160 tiles with a 16-pixel halo, with a cascade of eight SOR stages that
updates two pixels per cycle.

## Block diagram

```
             AXI4-Lite                                          irq
                 |                                               ^
            +---------+  job, shadow registers, abort            |
            | dof_csr |------------------------------------------+-----------+
            +---------+                                                       |
                 ^ error events                                               v
 AXI4 AR/R  +----------+ beats +----------+ words +------------+      +-------------+
 <--------->| dof_rdma |------>| dof_tile |------>|  dof_tmem  |<---->|   dof_lvl   |
            +----------+       +----------+       | banks, L1, |      | schedule,   |
                                 |      | prior   | L2 planes, |      | flow source,|
                         watches |      +-------->| records,   |      | upsampler   |
                                 v                | gradient   |      +-------------+
                            +---------+  coarse   | and flow   |        |prop   |state
                            | dof_pyr |---------->| arrays     |        v       |
                            +---------+  planes   +------------+   +----------+ |
                                                   | words  ^      | dof_warp | |
                                                   +------->|----->|          | |
                                                            |      +----------+ |
                                                            |           |       v
                                                  stored    |      +----------+ +---------+
                                                  gradients +------| dof_grad |>| dof_sor |
                                                  L1, L2 flow      +----------+ | 8 stages|
                                                                                +---------+
 AXI4 AW/W/B +----------+ rows, statistics  +---------+  L0 records             |
 <---------->| dof_wdma |<------------------| dof_out |<------------------------+
             +----------+                   +---------+
```

## Features

The specification is doc/interface.rst. doc/design.rst describes the units,
the passes of a tile and the tile memory, doc/design_review.rst keeps the
design reviews and doc/test_plan.rst the test plan. The RTL runs jobs of one,
two and three levels:

- AXI4-Lite registers, two parameter sets, a 16-entry job queue with
  tag-checked abort, shadow registers, status, error log and one interrupt
  (dof_csr);
- 2-D strided reads of the three frames, the validity mask and the prior, at
  any byte alignment, with up to 16 bursts of 16 beats outstanding and read
  errors tagged to their tile (dof_rdma);
- 224x160 tiles with a 16-pixel halo, border replication and a
  double-buffered tile bank (dof_tile, dof_tmem);
- 5x5 Gaussian decimation of the three frames to L1 and L2 while a tile
  loads, normalized over valid samples, with a bad flag per frame (dof_pyr);
- bilinear compensation of t-1 and t+1 by the upsampled flow of the level
  above from a window of plus or minus 16 rows at L0 and 8 at L1, marking
  samples outside the window, tile or frame invalid (dof_warp);
- the spatio-temporal gradient filter with programmable coefficients, data
  weight zeroed at masked, saturated or invalid samples, and the reciprocal
  by seed table and one Newton step (dof_grad);
- the cascade of eight SOR stages at two pixels per cycle, omega 1 to 1.75
  (dof_sor);
- the level and pass schedule with early stop on every level, the divergence
  guard, prior measurement and rejection at the coarsest level, and the
  upsampler (dof_lvl);
- confidence, per-pixel and per-tile flags, per-frame statistics and the
  row-by-row hand-over of the record array to the drain (dof_out);
- result writes with response accounting and a timeout (dof_wdma).

A read error corrupts only its own tile, which is written with confidence 0
and the read-error flag, and every other tile stays bit-identical.

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, one module per file; rtl/dof_top.f lists the synthesizable sources, rtl/dof_chk.f the bound checkers |
| dv/model/ | NumPy fixed-point model, float64 model, case generators and the measurement script |
| dv/tb/ | top-level testbench |
| dv/unit/ | unit testbenches |
| dv/tests/cases/ | case definitions written by the project |
| dv/formal/ | SymbiYosys proofs |
| dv/mutants/ | mutant table and runner |
| dv/coverage/ | coverage report, exclusions and cover points |
| doc/ | specification, design guide, design review and test plan |
| sw/include/ | C register header |
| syn/ | Yosys elaboration, synthesis and layout scripts |
| scripts/ | generators of the constant tables in RTL |

## Building and testing

The tests run with Verilator 5.052, slang, Yosys with read_slang, SymbiYosys
and Python 3.11 with NumPy and SciPy. .ci/run installs NumPy and SciPy and
runs the checks below.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang over the shipped build and its checkers |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with `N passed, N failed` |
| `make test-hd` | the 1920x1080 speed and error-containment cases (outside `make test`) |
| `make coverage` | line and branch coverage of rtl/ and the test plan's cover points, against 90% |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the mutant table, each fault planted in a copy and run against its test |
| `make synth` | synthesis of dof_top on ASAP7 |
| `make pnr UNIT=...` | layout of one unit on ASAP7 |

The test command is `make test`.

## Measured results

Every figure names the make target that measured it. Targets are the
specification's. The top-level figures come from `make test` (the cases of
dv/tests/cases, 448x320 and smaller frames) and `make test-hd` (1920x1080,
three levels, default schedule, read latency up to 200 cycles and 70% ready
on every channel unless said otherwise).

| Figure | Measured | Target | Make target |
|---|---|---|---|
| 1080p three-level job, cycles from start to completion | 4,753,037 cycles | 6.0 million | `make test-hd` (`hd_speed`) |
| The same at 50% write-ready | 4,757,471 cycles | 6.0 million | `make test-hd` (`hd_speed_wready50`) |
| Longest L0 pass, multi-level jobs (start to last record word) | 26,501 cycles | 27,000 | `make test-hd`, `make test` (`r2_vertical_16px` and the directed multi-level cases) |
| Longest L1 pass and L2 pass | 7,083 and 2,034 cycles | none | `make test-hd` (`hd_speed`) |
| Tile of a three-level job, one bank hand-over to the next | 74,952 cycles | none (about 76,000 in the budget) | `make test-hd` (`hd_speed`) |
| Loader per tile with the pyramid, first read command to bank offer | 24,929 cycles at most | within a tile's processing time | `make test` (`acc_rotation`, read latency up to 200 cycles) |
| Mean endpoint error of the RTL's records, translation (5.3, -3.6) px, rotation 1.5 degrees, divergence 2.5% | 0.0169, 0.0177, 0.0187 px | 0.3 px | `make test` (`acc_translation`, `acc_rotation`, `acc_divergence`) |
| RTL against the float64 model, same three sequences | 0.0086, 0.0127, 0.0128 px | 0.02 px | `make test` (same cases) |
| Rise of the RTL's endpoint error with 1% noise, 10% gain ramp, 1% masked | 0.0763 px | 0.15 px | `make test` (`acc_robustness`) |
| Read error in one tile of a 1080p job | that tile conf 0 and READ_ERR on every record, every other record bit-identical to the error-free run and the model | the same | `make test-hd` (`hd_read_error`) |
| Write error, write timeout in a 1080p job | only the failed burst's 32 records differ (write error); every record identical (timeout) | errors contained | `make test-hd` (`hd_write_error`, `hd_write_timeout`) |
| One-level L0 pass (start to last record word) | 25,947 cycles | 27,000 | `make test` (`r1_one_tile`) |
| Warp alone, one L0 pass at full rate | 25,132 cycles (first beat after 557) | none | `make test-warp` |
| Read stream, aligned 4 KB rows, 200-cycle latency | 1.00 beat per cycle | 16 bursts cover 200 cycles | `make test-rdma` |
| Line and branch coverage of rtl/ | 100.0% and 99.3%, 45 of 45 cover points hit | 90% | `make coverage` |
| Whole-design synthesis, ASAP7 | 790,037 cells, 605,464 um2 (494,332 of it macros), 900 macros, 39 minutes | none | `make synth` |
| Tile memory in macros (dof_tmem) | 9.57 Mbit in 612 macros | about 1.2 MB (9.6 Mbit) | `make synth` report step |
| All arrays in macros (tile memory and line buffers) | 11.17 Mbit in 900 macros | none; the plan estimated 0.9 Mbit of line buffers, they are 1.60 Mbit | `make synth` report step |
| Worst setup slack at 2,500 ps before placement, slow corner | +677 ps, no failing endpoint | 0 ps | `make synth` |
| dof_rdma layout, worst setup and hold slack (WC, BC) | +1022 / +64.8 ps, +1540 / +2.8 ps, every net routed, no DRC violation | 0 ps | `make pnr UNIT=dof_rdma` |

`make formal` proves the FIFO (including its register-file form) by PDR,
the SOR row lag and a two-stage cascade, the tile bank ownership with the
coarsest flow array's prior reads (12-inductive), the read burst accounting
by induction, the write burst accounting unbounded (3-inductive, with a
cover that reaches 16 outstanding bursts), the record-row ownership by PDR,
and the coarsest flow array's hand-over rules by PDR on an abstract loader
and solver. `make mutants` plants the 36 rows of dv/mutants/mutants.tsv, each
a deliberate test bug in a copy of the tree, and runs the test named in the
row. On a clean clone, `.ci/run` took 51 minutes on 8 cores. `make test`
ended with 17331 passed, 0 failed (65 top-level cases with 11 measurement
checks, 24 random scenarios, the unit tests and the model self-test),
`make coverage` and `make formal` (7 passed, 0 failed) passed, and `make
mutants` killed 30 of the 33 rows the table then held; row 7 is an open
survivor and rows 9 and 14 are waived as argued equivalent. The pyramid's
rows 34 to 36 were drawn after that run and were each killed in a run of
their own. Row 8 (the first pass of a level), an open survivor while only
one-level jobs ran, is killed.

The design is far above 40,000 cells, so `make pnr` lays out one unit at a
time from one config and SDC. Only dof_rdma has been routed.

## Known issues

Each line is one missing feature, missed target or failing case, with its
reason. The failing top-level cases are also named in dv/tb/known_issues.txt,
which keeps them out of the pass count of `make test`.

- One-level jobs whose drain is slowed by write backpressure take more than
  27,000 cycles in the first L0 pass of a tile: up to 28,078 cycles in the
  1080p cases at 70% write-ready (`r1_1080p`, `r1_frame_1080p`, generated
  with `gen_cases.py --slow`), and 27,638 to 27,910 in fifteen one-level
  cases of `make test`, which do not check the limit. Every record matches
  the model. The record former of a one-level job follows the previous
  tile's drain row by row, and a full tile's drain needs at least 25,600
  cycles at 70% duty. Multi-level jobs at the 1080p runs' 70% and 50%
  write-ready stay within the limit, because the drain runs alongside the
  next tile's coarse levels.
- The random scenarios of `make test` (`rnd_*` one-level, `rml_*` with one
  to three levels per job) report L0 passes of up to 71,058 cycles under
  their heavier write backpressure, and `r2_mixed_levels_queue` 27,406. They
  check records, not pass time, and the longest pass of a scenario was not
  traced to its job or level.
- With early stop ending L2 and L1 after their first pass and 50%
  write-ready, the review of the multi-level design (doc/design_review.rst,
  M3) works out a first L0 pass of about 28,700 cycles, over the 27,000-cycle
  limit. No test runs that case yet.
- `make pnr` has laid out dof_rdma only, so the whole design's timing is the
  synthesis estimate before placement (ideal clocks, reset paths left out).
  The top-level test on a synthesized netlist and the gate-level reset check
  of the whole design have not been run.
- A read-error tile is checked for confidence 0 and its flags only, because
  its zeroed bytes depend on the burst split, which the specification leaves
  free. Every other tile is compared bit for bit.
- Mutant row 7 survives without a new test (dv/mutants/waivers.txt gives the
  reason); rows 9 and 14 are argued equivalent, not proved with eqy.
- Verilator 5.052 does not count the taken side of an `if` whose body returns
  from a function, so the gradient clamps of dof_grad_pe, the saturation of
  the doubled flow in the upsampler, the prior's column clamps and the L1
  gradient address are not measured by `make coverage`
  (dv/coverage/exclusions.txt lists them as gaps). Two more points are
  uncovered without an entry: the queue's tail update on a pop in the same
  cycle as a queue flush in dof_csr_queue (a job starting in the cycle a
  flush is applied) and the saturation of an update sum above 2^32-1 in
  dof_sor_sum.
- No three-level case keeps a prior that was measured; the measured and kept
  prior is tested on two-level and one-level jobs.
