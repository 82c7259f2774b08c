# Dandiya-OFE

Dandiya-OFE is a dense optical flow engine written in SystemVerilog for
1920x1080 luma at 60 frames per second. It takes three consecutive luma
frames (t-1, t, t+1) from memory and writes one 64-bit record per pixel with
the flow (u, v), the luminance change xi, an 8-bit confidence and flags. It
solves a Horn-Schunck problem with the luminance term of "A Design for the
178-MHz WXGA 30-fps Optical Flow Processor Based on the HOE Algorithm", on a
three-level pyramid with motion compensation, on 224x160 tiles with a
16-pixel halo. A cascade of eight SOR stages updates two pixels per cycle,
with the four-diagonal local average that makes the Gauss-Seidel update
pipelineable and omega applied as a shift and add. The block has one clock
of 400 MHz (2,500 ps), which gives 6.67 million cycles per 1080p60 frame.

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

The RTL contains every feature of the requirements' three releases: the
single-level path from job queue to writeback, the pyramid with warp, level
scheduler and early stop, and the validity, saturation, guard, prior
rejection, confidence, statistics and error containment around them. It
runs jobs of one, two and three levels.

- AXI4-Lite registers on a 32-bit subordinate, two parameter sets, a 16-entry job queue with tag-checked abort, shadow registers latched at job start, status, error log and one interrupt (dof_csr)
- 2-D strided reads on the 128-bit AXI4 manager of the three 8- or 12-bit frames, the validity mask and the prior, at any byte alignment, with up to 16 bursts of 16 beats outstanding and read errors tagged to their tile (dof_rdma)
- 224x160 tiles with a 16-pixel halo (9x7 tiles of 256x192 padded pixels on a 1080p frame), border replication at the frame edges and a double-buffered tile bank (dof_tile)
- two tile banks and the record, gradient and coarse flow arrays in about 1.2 MB of SRAM macros, each region handed between the loader, the gradient writer, the solver and the output by an ownership handshake (dof_tmem)
- 5x5 Gaussian decimation of the three frames to L1 and L2 while a tile loads, normalized over valid samples, with a bad flag per frame (dof_pyr)
- bilinear compensation of t-1 and t+1 by the upsampled flow of the level above from a window of plus or minus 16 rows at L0 and 8 at L1, marking samples outside the window, tile or frame invalid (dof_warp)
- the spatio-temporal gradient filter with programmable signed coefficients, data weight zeroed at masked, saturated or invalid samples, and the reciprocal by seed table and one Newton step (dof_grad)
- the cascade of eight SOR stages at two pixels per cycle with row-lag buffers between the stages, omega 1, 1.25, 1.5 or 1.75, and alpha squared and lambda squared from registers (dof_sor)
- the level and pass schedule (by default 32, 16 and 16 iterations from coarse to fine) with early stop on every level, the divergence guard that drops a tile to omega 1 and flags it, prior measurement and rejection at the coarsest level, and the upsampler that doubles the flow (dof_lvl)
- halo crop, confidence from residual, gradient structure and validity, per-pixel and per-tile flags, per-frame statistics (magnitude histogram, count of pixels with confidence 0, residual sum) and the row-by-row hand-over of the record array to the drain (dof_out)
- result writes with response accounting and a timeout that reports every late burst once, even while the error log is not taken (dof_wdma)

Each record holds u and v as 16-bit two's complement with 5 fractional
bits, xi in 16 bits, and the confidence and flags in 8 bits each. A job can
read the previous frame's records back in the same format as its prior,
which becomes the initial flow of the coarsest level unless its residual
rejects it. A read error corrupts only its own tile, which is written with
confidence 0 and the read-error flag, and every other tile stays
bit-identical.

The corner cases of the specification each have a top-level case: a corner
tile whose flow points out of the frame (`r2_corner_outward`), the
64-pixel-wide L2 tile where row lag is tightest (`r2_l2_row_lag`), a flat
frame (`r1_flat`, `r2_flat_three_level`), a half-saturated frame
(`r1_half_saturated`, `r2_half_saturated_three_level`) and a job aborted
with reads outstanding (`r1_abort`, `r2_abort_tile_load`). The block has one
clock domain and one reset, and `r1_reset` resets it once with reads and
once with writes outstanding, with a job push or a register read in the
first cycle after each reset. None of the later work of the requirements is
built (forward-backward consistency, the stereo disparity mode, a fourth
level with four lanes for 3840x2160, region-of-interest job lists and
per-camera prior contexts).

The specification is doc/interface.rst. The design guide (doc/design.rst)
describes the units, the passes of a tile and the tile memory,
doc/design_review.rst keeps the design reviews, doc/test_plan.rst the test
plan, and doc/signoff.rst the conditions and detail of every sign-off run.

## Building and testing

The tests run with Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys, eqy and Python 3.11 with NumPy and SciPy. .ci/run installs make,
g++, Python, ccache and time from Debian where they are missing, and NumPy and
SciPy from PyPI. Debian serves Verilator 5.032 and Yosys 0.52 without the
slang front end, and no slang, SymbiYosys or eqy, so .ci/run takes these
tools from the machine and fails when one of them is missing. It runs lint,
elab, `make test COVERAGE=1`, coverage-report, formal and mutants, and fails
if any stage fails. The test command is `make test`.

The top-level testbench (dv/tb) is directed SystemVerilog under Verilator,
with an AXI memory model of random latency and ready backpressure. Every
simulation starts from random register and memory contents with the bound
checkers on. Every top-level case compares every record with the NumPy
fixed-point model (dv/model) bit for bit, except in a read-error tile, where
the confidence is checked, and the flags too in the cases that measure
containment. rtl/dof_top.f lists the synthesizable
sources and rtl/dof_chk.f the bound checkers, and sw/include holds the C
register header.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang over the shipped build and its checkers |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with `N passed, N failed` |
| `make test COVERAGE=1` | the same tests on the same seeds with every model built once with coverage, leaving the data for `make coverage-report` |
| `make test-NAME` | one test of `make test`, for example `make test-sor` or `make test-top` |
| `make test-hd` | the 1920x1080 speed, traffic and error-containment cases (outside `make test`) |
| `make test-hd-slow` | the one-level 1920x1080 cases `r1_1080p` and `r1_frame_1080p`, known issues that the target counts (outside `make test`) |
| `make coverage-report` | line and branch coverage of rtl/ and the test plan's cover points against 90% |
| `make coverage` | `make test COVERAGE=1`, then `make coverage-report` |
| `make formal` | the SymbiYosys proofs and the eqy proof |
| `make mutants` | the mutant table, each fault planted in a copy and run against its test |
| `make synth` | synthesis of dof_top on ASAP7, then `make synth-report` |
| `make synth-report` | cells, memory arrays, tile memory size, setup timing and the timing of each parent's own logic on the `make synth` netlist, failing on negative setup slack or no timed path, on RAM macros that differ from the memory report, on a tile memory of 10,000,000 bits (1.25 MB) or more or a size it cannot read, and on a parent or sub-unit instance it cannot find |
| `make synth-unit UNIT=...` | synthesis of one unit or sub-unit with the same report, with `KEEP="..."` listing each module's own cells, or with `OWN=1` the unit's own logic only and no timing |
| `make pnr UNIT=...` | flat layout of one unit, sub-unit or parent on ASAP7, checked by syn/pnr_check.py |
| `make pnr-cover` | check that the module table of doc/signoff.rst (Physical layout) has one row for every module of rtl/dof_top.f |
| `make gls` | gate-level runs on one dof_top netlist: the reset check from X under Icarus, then one top-level case under Verilator |
| `make gls-unit UNIT=...` | the reset check from X under Icarus on the netlist of dof_grad or dof_rdma |
| `make ram-map` | the synthesis RAM wrappers with the macro models against a reference array (outside CI) |
| `make format-check` | Verible formatting of every SystemVerilog file under rtl/ and dv/ (outside CI) |

## Measured results

Every figure names the make target that measured it, and the targets are
the specification's. The top-level figures come from `make test` (the
directed cases of dv/tests/cases and the random scenarios, on frames of at
most 0.55 megapixels) and `make test-hd` (1920x1080, three levels, default
schedule, read latency up to 200 cycles and 70% ready on every channel
unless said otherwise). doc/signoff.rst gives the conditions of each run.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| 1080p three-level job, cycles from start to completion | 4,753,038 cycles | 6.0 million | `make test-hd` (`hd_speed`) |
| The same at 50% write-ready | 4,757,472 cycles | 6.0 million | `make test-hd` (`hd_speed_wready50`) |
| The same with 12-bit frames, mask, prior and statistics | 4,767,859 cycles | 6.0 million | `make test-hd` (`hd_traffic_full`) |
| Longest L0 pass of three-level jobs at 50% write-ready or more (start to last record word) | 26,502 cycles | 27,000 | `make test-hd` (every 1080p case), `make test` (`r2_vertical_16px`, the directed and random multi-level cases); the misses at lower write-ready, on one-level jobs, after early stops and after short coarse schedules are listed under Known issues |
| Longest L1 pass and L2 pass | 7,083 and 2,034 cycles | none | `make test-hd` (every 1080p case) |
| One-level 1080p jobs, longest L0 pass | 27,930 cycles (`r1_1080p`), 28,078 cycles (`r1_frame_1080p`), misses listed under Known issues | 27,000 | `make test-hd-slow` |
| AXI traffic of the 1080p three-level job over its span (first accepted address to last response, 400 MHz) | 2.134 GB/s, 25,362,560 bytes in 4,753,004 cycles (`hd_speed`), 2.132 GB/s in 4,757,438 cycles (`hd_speed_wready50`), 3.400 GB/s, 40,522,880 bytes in 4,767,825 cycles with 12-bit frames, mask, prior and statistics (`hd_traffic_full`) | at most 3.96 GB/s (about 3.6 GB/s and 10%) and below the port's 6.4 GB/s | `make test-hd` (`hd_speed`, `hd_speed_wready50`, `hd_traffic_full`) |
| The same traffic averaged over a 60 frames per second frame period, for information | 1.522 GB/s (`hd_speed`, `hd_speed_wready50`), 2.431 GB/s (`hd_traffic_full`) | none | `make test-hd` (same cases) |
| Bytes of these jobs against the expectation from the specification | 8,773,632 read and 16,588,928 written (`hd_speed`, `hd_speed_wready50`), 23,933,952 read and 16,588,928 written (`hd_traffic_full`) | exactly the expectation | `make test-hd` (same cases) |
| Tile of a three-level job, one bank hand-over to the next | 74,952 cycles | none (about 76,000 in the budget) | `make test-hd` (`hd_speed`) |
| Loader per tile with the pyramid, first read command to bank offer | 24,929 cycles at most | none (within a tile's processing time) | `make test` (`acc_rotation`, read latency up to 200 cycles) |
| Mean endpoint error of the RTL's records on textured scenes warped by SciPy's map_coordinates, translation (5.3, -3.6) px, rotation 1.5 degrees, divergence 2.5% | 0.0169, 0.0177, 0.0187 px | 0.3 px | `make test` (`acc_translation`, `acc_rotation`, `acc_divergence`) |
| RTL against the float64 model, same three sequences | 0.0086, 0.0127, 0.0128 px | 0.02 px | `make test` (same cases) |
| Rise of the RTL's endpoint error with 1% noise, 10% gain ramp, 1% masked | 0.0763 px | 0.15 px | `make test` (`acc_robustness`) |
| Read error in one tile of a 1080p job | that tile conf 0 and READ_ERR on every record, every other record bit-identical to the error-free run and the model | the same | `make test-hd` (`hd_read_error`) |
| Write error, write timeout in a 1080p job | only the failed burst's 32 records differ (write error); every record identical (timeout) | errors contained | `make test-hd` (`hd_write_error`, `hd_write_timeout`) |
| One-level L0 pass of a single-tile job (start to last record word) | 25,949 cycles | 27,000 | `make test` (`r1_one_tile`) |
| Warp alone, one L0 pass at full rate | 25,132 cycles (first beat after 557) | none | `make test-warp` |
| Read stream, aligned 4 KB rows, 200-cycle latency | 1.00 beat per cycle | 16 bursts cover 200 cycles | `make test-rdma` |
| Line and branch coverage of rtl/ | 100.0% and 100.0%, 46 of 46 cover points hit | 90% | `make coverage` |
| Whole `.ci/run` on a clean clone | 975 s on eight cores beside a layout; 2,518 s on two (`taskset -c 0,1`) on the earlier code, not repeated since the last cases were added | about half an hour | `.ci/run` (doc/signoff.rst, Continuous integration) |
| SymbiYosys and eqy proofs | 9 of 9 proofs pass: SOR row lag (8-inductive) and two-stage cascade (4-inductive), one owner per tile bank (12-inductive), every read burst (4-inductive) and write burst (3-inductive) retired once across abort, FIFO, record-row and coarse-array ownership, job start (PDR) and mutant row 14 (eqy) | every proof passes, a bounded one at its stated depth | `make formal` |
| Mutant table of deliberate test bugs | 36 rows, 34 killed, rows 9 and 14 waived with reasons (row 14 proved equivalent by eqy, the condition of row 9 never holds) | every row killed or proved equivalent, at most two waived | `make mutants` |
| Whole-design synthesis, ASAP7 | 789,712 cells, 605,475 um2 (494,332 of it macros), 900 macros, 52 minutes (2,019 s of processor time, 3.7 GB) on six cores shared with two layouts and other builds | none | `make synth` |
| Tile memory in macros (dof_tmem), whole capacity | 9,916,416 bits (1.24 MB, 1.18 MiB) in 612 macros, of which the arrays use 9,566,208 | about 1.2 MB of macros, checked as below 1.25 MB (10,000,000 bits) | `make synth-report` |
| All arrays in macros (tile memory and line buffers) | 11.17 Mbit in 900 macros | none; the plan estimated 0.9 Mbit of line buffers, they are 1.60 Mbit | `make synth-report` |
| Worst setup slack at 2,500 ps before placement, slow corner | +683 ps (`clk`), +1,911 ps (`port_clk`), no failing endpoint | 0 ps | `make synth-report` |
| dof_top netlist started from X under Icarus, reset held one cycle | every AXI and AXI4-Lite valid and ready, both responses and irq known after reset, inputs idle (13 checks) and with a register access in the first cycle (18 checks) | every control output known | `make gls` |
| `r2_min_size_three_level` on the dof_top netlist under Verilator | 195,786 cycles as on the RTL, all 2,376 records equal to the model, 81 passed, 0 failed | the case passes | `make gls` |

The design is far above 40,000 cells, so it is laid out unit by unit.
`make pnr UNIT=...` lays out one unit, full-size sub-unit or parent flat,
from one config (syn/config.mk) and SDC (syn/constraints.sdc). A layout
passes when syn/pnr_check.py finds every net routed, no router DRC violation
and no negative setup or hold slack in any path group at 2,500 ps at the
slow and fast corners. The 24 layouts in the layout table of
doc/signoff.rst (Physical layout) pass, among them the flat parent
dof_sor_stage, and the table gives their sizes, slacks and flow times.
Layout is not finished. The tile memory sub-units dof_tmem_coarse and
dof_tmem_rec and the flat parents dof_pyr, dof_tmem_frames and
dof_warp_path missed after two attempts each, and the own logic of the six parents that are not laid out is timed
only by `make synth`, before placement. Every module of rtl/dof_top.f has a row in
the module table of doc/signoff.rst with the layouts that hold it, which
`make pnr-cover` checks. doc/signoff.rst (Gate level) describes the
gate-level runs.

## Known issues

Each line is one missing feature, missed target, failing case or missing
check, with its reason. The name in parentheses at the end of a line is the
section of doc/signoff.rst that gives the detail. The failing top-level
cases are also named in dv/tb/known_issues.txt.

- The L0 pass limit of 27,000 cycles is missed on one-level jobs, below 50% write-ready, after early stops and when a short coarse schedule leaves the previous tile's drain too little time, because the first L0 pass of a tile waits for that drain (`r1_1080p`, `r1_frame_1080p`, `r3_early_stop_drain_wready50` and `r3_found_short_coarse_wready50` fail). (L0 pass limit)
- The dof_tmem_coarse layout fails, because its hold repair stops at the resizer's buffer limit. (Tile memory coarse layout)
- Seventeen passing layouts ran before hold repair could use the HB delay cells, seven of them routed no higher than M6, and have not been laid out again, so their figures are those of the older config. (Layouts before the hold delay cells)
- The dof_tmem_rec layout missed after two attempts, because detailed placement found no room for the resizer's buffers between its RAMs, and with wider halos its global route did not clear the congestion on the RAM output nets. (Tile memory record layout)
- The dof_pyr layout missed after two attempts, because detailed route moved its port hold 12.4 ps past the 50 ps margin, and a 100 ps margin reached the resizer's buffer limit. (Parents)
- The dof_tmem_frames layout missed after two attempts, because with 3 um halos clock tree synthesis found no legal site for one clock cell among its 462 RAMs, and with 5 um halos its RAMs did not fit the core in macro placement. (Parents)
- The dof_warp_path layout missed after two attempts, because detailed placement found no room for the resizer's buffers between its 90 RAMs, and with 5 um halos its RAMs did not fit the core in macro placement. (Parents)
- dof_out, dof_warp, dof_grad, dof_sor, dof_tmem and dof_top are not laid out for this release, because their flat netlists are over the machine's limit or their own logic is only the wiring between sub-units that have layouts, so their own logic is timed by `make synth` before placement only. The lines below give the own cells and the worst setup slack at WC of the paths that `make synth-report` assigns to the parent. (Parents)
  - dof_out has 2 own cells and no own flop, with +810.8 ps on the paths that leave its sub-units.
  - dof_warp has 578 own cells with one flop, with +1,154.0 ps on the paths that leave its sub-units.
  - dof_grad has 9,127 own cells, its line buffers and output FIFO among them, with +1,071.5 ps at its 3,198 own flop and macro endpoints.
  - dof_sor has 8,077 own cells, with +737.0 ps on the paths that start at its own flops.
  - dof_tmem has 4 own cells and no own flop, with +1,092.7 ps on the paths that leave its sub-units.
  - dof_top has 15 own cells and no flop, with +735.8 ps on the paths between its units.
- A read-error tile is checked for confidence 0 and its flags only, because its zeroed bytes depend on the burst split, which the specification leaves free. (Checks with limits)
- The write DMA's proof leaves WTIMEOUT free from 0 to 8 cycles only and commands up to 512 bytes in a 64 KB window, so longer timeouts and larger commands are not proved. (Checks with limits)
- The pass check skips cases where an abort acts or the block is reset, because the model does not say where such a job stops. (Checks with limits)
- The gradient clamps, the upsampler's saturation, the prior's column clamps and the L1 gradient address are excluded from the coverage count, because Verilator 5.052 does not count the taken side of an `if` whose body returns from a function. (Checks with limits)
- The 1080p frame time, traffic and error containment are measured only by `make test-hd`, because CI does not run it, so a change that breaks them can pass CI. (Checks with limits)
- Seven rules of the specification are reached in part or not at all, such as the high word of the residual sum, `PROGRESS` tile fields above 16 and thresholds met exactly with more than one core pixel, because test frames are small. (Checks with limits)
- The check scripts have four known gaps, such as a mutant run killed from outside counting as killed and no report of unconstrained layout endpoints, because they were found by a probe late and are not fixed yet. (Checks with limits)
- P3 of the design review has no covering test, because the rule binds software and has no outcome at the ports. (Checks with limits)
- CI meets its aim of half an hour on eight cores (975 s) but took 2,518 s on two cores on the earlier code, because its stages take about 5,800 s of processor time, and the two-core run has not been repeated on the current code. (CI and tools)
- `.ci/run` does not install Verilator 5.052, slang, Yosys with read_slang, SymbiYosys or eqy, because Debian does not serve them. (CI and tools)
