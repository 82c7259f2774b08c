# Write burst accounting and timeout
# The prove task is unbounded: with the pointer, beat, deadline and command invariants of the
# harness the properties are 3-inductive, for every WTIMEOUT from 0 to 8 held through a job and
# with the event consumer free to stall. It runs on Bitwuzla, because Yices had not closed the
# induction step after 15 minutes. The cover task reaches a burst completed under abort
# (10 cycles), a response in its deadline cycle (11), the write error of a late burst (13), a
# timeout at WTIMEOUT 8 (18), 16 outstanding bursts (30) and a full event queue (43).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 44

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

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
