# Bank owners at job start
# The prove task is unbounded (abc pdr) over dof_csr, dof_tile_seq and dof_lvl together, with
# no assumption on when a job starts: it shows that dof_csr starts a job only while the sequencer
# is not busy and the scheduler waits for a bank with nothing pending, and that both banks are
# then with the loader. The units see the register block's start and abort with free settings,
# the other units' idle outputs and the end of the writes are free, and the flow source's idle
# output and the scheduler's pass limits are cut points. Each of these only widens what the
# proof covers. The cover task reaches a job start after an abort that caught a bank with the
# solver (62 cycles). To keep that search short it also frees the queue level, the legality
# check and the acceptance of an abort in dof_csr, so a job needs no register writes there.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 64

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top dof_tile_start_formal -f rtl/dof_top.f dof_tile_start_formal.sv
cutpoint w:u_lvl.source_idle w:u_lvl.div_limit w:u_lvl.stop_limit w:u_lvl.reject_limit
cover: cutpoint w:u_csr.queue_level w:u_csr.job_illegal w:u_csr.abort_accept
prep -top dof_tile_start_formal

[files]
rtl
dv/formal/dof_tile_start_formal.sv
