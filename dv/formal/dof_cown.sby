# Coarsest flow array ownership
# The checker's properties are proved unbounded (abc pdr) on an abstract loader and solver that
# follow the hand-over rules, the loader starting the next tile while its last one is still
# offered. The sequencer's own side of the rule is proved in dof_tile_bank. The cover task
# reaches a second tile's prior on two- and three-level jobs.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top dof_cown_formal -f files.f
prep

[files]
rtl/pkg/dof_pkg.sv
rtl/chk/dof_cown_chk.sv
dv/formal/dof_cown_formal.sv

[file files.f]
dof_pkg.sv
dof_cown_chk.sv
dof_cown_formal.sv
