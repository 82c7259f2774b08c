# Bank owners at job start
# The prove task is unbounded (abc pdr) over dof_tile_seq and dof_lvl together. Only the start
# rule of dof_csr is assumed: a job starts when the scheduler reports idle and the sequencer is
# not busy. The flow source's idle output and the scheduler's pass limits are cut points,
# which only widens what the proof covers. The cover task reaches a job start after an abort
# that caught a bank with the solver.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 50

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top dof_tile_start_formal -f rtl/dof_top.f dof_tile_start_formal.sv
cutpoint w:u_lvl.source_idle w:u_lvl.div_limit w:u_lvl.stop_limit w:u_lvl.reject_limit
prep -top dof_tile_start_formal

[files]
rtl
dv/formal/dof_tile_start_formal.sv
