# Check ring rows
# One window row of one tile, both picked by the solver, is followed through its issue, fill, tap
# reads and release on frames of up to 64 rows, with a free fetcher and a free drain held to the
# ring's rules. The rows task proves by induction at depth 1 that no grant, tap read or end of
# tile comes before the row is written, that its beats and taps use its slot, and that no other
# row is written there while an output row still reaches it. Its ring_ lemmas about the ring's
# counts hold without the tracked row, so the ring task proves them alone and the rows task
# assumes them. The cover task reaches a grant at the row's edge and a read of both its taps.

[tasks]
ring
rows
cover

[options]
ring: mode prove
ring: depth 1
rows: mode prove
rows: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top dof_fbring_formal -G FRAME_ROWS=64 -f files.f
prep -top dof_fbring_formal
ring: chformal -remove t:$check n:*ap_* n:*track_* %u %i
rows: chformal -assert2assume t:$check n:*ring_* %i
cover: chformal -assert2assume

[files]
rtl/pkg/dof_pkg.sv
rtl/if/dof_stream_if.sv
rtl/common/dof_rf_1r1w.sv
rtl/out/dof_out_fbring.sv
dv/formal/dof_fbring_fetch.sv
dv/formal/dof_fbring_formal.sv

[file files.f]
dof_pkg.sv
dof_stream_if.sv
dof_rf_1r1w.sv
dof_fbring_fetch.sv
dof_out_fbring.sv
dof_fbring_formal.sv
