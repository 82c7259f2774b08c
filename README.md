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
is doc/design_review.rst.

What the RTL does today is listed under Status, with the known issues.

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, one module per file; rtl/dof_top.f lists the synthesizable sources, rtl/dof_chk.f the bound checkers |
| dv/model/ | NumPy fixed-point model, float64 model and case generator |
| dv/tb/ | top-level testbench |
| dv/unit/ | unit testbenches |
| dv/tests/cases/ | case definitions written by the project |
| doc/ | specification and design review |
| sw/include/ | C register header |
| syn/ | Yosys scripts |
| scripts/ | generator of the constant table in RTL |

## Building and testing

The tests run with Verilator 5.052, slang, Yosys with read_slang, Python 3.11
with NumPy and SciPy.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang over the shipped build and its checkers |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with `N passed, N failed` |

The test command is `make test`.

## Status

Work in progress.
