# Dandiya-OFE

Dandiya-OFE is a dense optical flow engine written in SystemVerilog. It takes
three consecutive luma frames (t-1, t, t+1) from memory and writes one 64-bit
record per pixel with the flow (u, v), the luminance change xi, an 8-bit
confidence and flags. It solves a Horn-Schunck problem with the luminance
term of "A Design for the 178-MHz WXGA 30-fps Optical Flow Processor Based on
the HOE Algorithm", on 224x160 tiles with a 16-pixel halo, with a cascade of
eight SOR stages that updates two pixels per cycle.

## Block diagram

```
             AXI4-Lite                                   irq
                 |                                        ^
            +---------+  job, shadow registers, abort     |
            | dof_csr |-----------------------------------+------------+
            +---------+                                                 |
                 ^ error events                                         v
 AXI4 AR/R  +----------+ beats +----------+ words +----------+  +---------------+
 <--------->| dof_rdma |------>| dof_tile |------>| dof_tmem |  |    dof_lvl    |
            +----------+       +----------+       | banks,   |  | passes, flow  |
                                    | prior       | records, |<-| source        |
                                    +------------>| reader   |  +---------------+
                                                  +----------+      |flow
                                                      | frames      v
                                                  +----------+  +---------+
                                                  | dof_grad |->| dof_sor |
                                                  +----------+  | 8 stages|
                                                                +---------+
 AXI4 AW/W/B +----------+ rows, statistics  +---------+  records   |
 <---------->| dof_wdma |<------------------| dof_out |<-----------+
             +----------+                   +---------+
```

## Features

The specification is doc/interface.rst. It covers the whole block, with
three pyramid levels and every robustness feature. The design review record
is doc/design_review.rst. The RTL built so far runs one-level jobs, the
scope of the first release, whose layout sign-off is not complete:

- AXI4-Lite registers, two parameter sets, a 16-entry job queue with
  tag-checked abort, shadow registers, status, error log and one interrupt
  (dof_csr);
- 2-D strided reads of the three frames, the validity mask and the prior, at
  any byte alignment, with up to 16 bursts of 16 beats outstanding and read
  errors tagged to their tile (dof_rdma);
- 224x160 tiles with a 16-pixel halo, border replication and a
  double-buffered tile bank (dof_tile, dof_tmem);
- the spatio-temporal gradient filter with programmable coefficients, data
  weight zeroed at masked or saturated pixels, and the reciprocal by seed
  table and one Newton step (dof_grad);
- the cascade of eight SOR stages at two pixels per cycle, omega 1 to 1.75
  (dof_sor);
- prior input with per-tile measurement and rejection, the divergence guard
  and early stop on L0 (dof_lvl);
- confidence, per-pixel and per-tile flags, per-frame statistics and the
  row-by-row hand-over of the record array to the drain (dof_out);
- result writes with response accounting and a timeout (dof_wdma).

A read error corrupts only its own tile, which is written with confidence 0
and the read-error flag. The pyramid, the warp and the multi-level
scheduling are not built yet (see Known issues).

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, one module per file; rtl/dof_top.f lists the synthesizable sources, rtl/dof_chk.f the bound checkers |
| dv/model/ | NumPy fixed-point model, float64 model and case generator |
| dv/tb/ | top-level testbench |
| dv/unit/ | unit testbenches |
| dv/tests/cases/ | case definitions written by the project |
| dv/formal/ | SymbiYosys proofs |
| dv/mutants/ | mutant table and runner |
| dv/coverage/ | coverage report and exclusions |
| doc/ | specification and design review |
| sw/include/ | C register header |
| syn/ | Yosys elaboration, synthesis and layout scripts |
| scripts/ | generator of the constant table in RTL |

## Building and testing

The tests run with Verilator 5.052, slang, Yosys with read_slang, SymbiYosys
and Python 3.11 with NumPy and SciPy. .ci/run installs NumPy and SciPy and
runs the checks below.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang over the shipped build and its checkers |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with `N passed, N failed` |
| `make coverage` | line and branch coverage of rtl/ over the same tests, against 90% |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the mutant table, each fault planted in a copy and run against its test |
| `make synth` | synthesis of dof_top on ASAP7 |
| `make pnr UNIT=...` | layout of one unit on ASAP7 |

The test command is `make test`.

## Measured results

Every figure names the make target that measured it. Targets are the
specification's. On a clean clone, `make test` ended with 13252 passed, 0
failed (31 top-level cases, 12 random scenarios, the unit tests and the model
self-test), and `make formal` with 6 passed, 0 failed.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| L0 pass over a padded 256x192 tile, SOR cascade alone at full rate | 25,784 cycles | 27,000 | `make test-sor` |
| L0 pass inside a one-level job (start to last record word) | 25,947 cycles | 27,000 | `make test-top` (`r1_one_tile`) |
| Prior measurement pass over an L0 tile | 24,735 cycles | none | `make test-top` (`r3_prior_reject_one_level`) |
| One-level 1920x1080 job, latency up to 200 cycles, 70% ready duty | 3,397,791 cycles | none for one-level jobs | `r1_frame_1080p`, generated with `gen_cases.py --slow` and run with `dv/tb/run_cases.sh` |
| Read stream, aligned 4 KB rows, 200-cycle latency | 1.00 beat per cycle | 16 bursts cover 200 cycles | `make test-rdma` |
| Write stream into a ready memory | 1.00 beat per cycle | none | `make test-wdma` |
| Mean endpoint error, three-level models, translation, rotation, divergence | 0.005 to 0.022 px | 0.3 px | `make test-model` (models only) |
| Fixed-point against float64 model, small translation, three levels | 0.0144 px | 0.02 px | `make test-model` (models only) |
| Rise of endpoint error with 1% noise, 10% gain ramp, 1% masked | 0.074 px | 0.15 px | `make test-model` (models only) |
| Line and branch coverage of rtl/ | 99.3% and 98.4% | 90% | `make coverage` |
| dof_rdma layout on ASAP7, worst setup and hold slack (WC, BC) | +1022 / +64.8 ps, +1540 / +2.8 ps, every net routed, no DRC violation | 0 ps | `make pnr UNIT=dof_rdma` |
| Tile memory and line buffers in RAM macros | 7.78 Mbit in 667 macros | about 1.2 MB with the coarse arrays | `make synth` report step |

The design is far above 40,000 cells, so `make pnr` lays out one unit at a
time from one config and SDC. Only dof_rdma has been routed. `make synth` of
the whole dof_top and the dof_grad layout (about 64,000 cells) did not finish
in the time they were given.

`make formal` proves the FIFO (including its register-file form) by PDR, the
SOR row lag and a two-stage cascade, the tile bank ownership and the read
burst accounting by induction, and the record-row ownership by PDR. The
write burst accounting is proved to a depth of 16 cycles only. `make
mutants` plants the 30 rows of dv/mutants/mutants.tsv, half of them in
control logic, each in a copy of the tree. On a clean clone 25 were killed,
two survivors are argued equivalent and two are open, as
dv/mutants/waivers.txt says, and row 27 survived; the partial-edge case now
crosses a 16 MB output boundary, and a rerun of that row alone killed it.

## Known issues

Each line is one missing feature, missed target or failing case, with its
reason. The failing top-level cases are also named in dv/tb/known_issues.txt,
which keeps them out of the pass count of `make test`.

- Jobs with two or three levels are not supported yet: dof_pyr, dof_warp, the
  upsampler, the coarse-level arrays of dof_tmem (L1 and L2 frames, gradient
  array, L1 and L2 flow arrays) and the multi-level schedule of dof_lvl are
  not built. Such a job runs its L0 passes only, from zero flow, so its output
  does not follow the specification. The twelve multi-level cases of
  dv/tests/cases/later.json are listed as known issues.
- The accuracy target (mean endpoint error at most 0.3 px), the fixed-point
  against float64 target (0.02 px) and the robustness target (rise at most
  0.15 px) are measured on the NumPy models only (`make test-model`), not on
  the RTL, which lacks the pyramid and warp.
- The speed target of 6.0 million cycles for a 1080p frame with the default
  three-level schedule is not measured, because the multi-level schedule is
  not built.
- One-level 1080p jobs at 70% write-ready (`r1_1080p`, `r1_frame_1080p`,
  generated with `gen_cases.py --slow`) match the model on every record, but
  the first L0 pass of most tiles takes up to 28,078 cycles against the
  27,000-cycle limit per pass. The record former of a one-level job follows
  the previous tile's drain row by row, and a full tile's drain needs at
  least 25,600 cycles at that duty. Passes inside a tile take 25,9xx cycles.
- The warp window prefill, the per-frame saturation flags of warped samples
  and the coarse-level mask handling of the second design review are
  specified but not built.
- The test plan's cover points are not written: `make coverage` measures
  line and branch coverage only.
- `make synth` of the whole dof_top and `make pnr` of any unit other than
  dof_rdma have not completed. The top-level test on a synthesized netlist
  has not been run.
- The write DMA proof is bounded (16 cycles) and does not reach 16
  outstanding bursts.
- A read-error tile is checked for confidence 0 and its flags only, because
  its zeroed bytes depend on the burst split, which the specification leaves
  free.
- Mutant rows 7 and 8 survive without a new test (dv/mutants/waivers.txt
  gives the reasons); rows 9 and 14 are argued equivalent, not proved with
  eqy.
- Verilator 5.052 does not count the taken side of an `if` whose body returns
  from a function, so the gradient clamps of dof_grad_pe are not measured by
  `make coverage`.
