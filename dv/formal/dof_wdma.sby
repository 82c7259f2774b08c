# Write burst accounting
# The prove task is unbounded: the pointer and beat invariants of the harness make it
# 3-inductive, so it covers 16 outstanding bursts. The cover task reaches 16 outstanding bursts
# (30 cycles) and a burst completed under abort.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang --top dof_wdma_formal -f files.f
prep

[files]
rtl/pkg/dof_pkg.sv
rtl/if/dof_stream_if.sv
rtl/if/dof_job_if.sv
rtl/common/dof_fifo.sv
rtl/common/dof_rf_1r1w.sv
rtl/wdma/dof_wdma.sv
dv/formal/dof_wdma_formal.sv

[file files.f]
-D SYNTHESIS
dof_pkg.sv
dof_stream_if.sv
dof_job_if.sv
dof_fifo.sv
dof_rf_1r1w.sv
dof_wdma.sv
dof_wdma_formal.sv
