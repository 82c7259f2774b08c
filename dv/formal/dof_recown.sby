[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top dof_recown_formal -f files.f
prep

[files]
rtl/pkg/dof_pkg.sv
rtl/if/dof_recown_if.sv
rtl/tmem/dof_tmem_recown.sv
dv/formal/dof_recown_formal.sv

[file files.f]
dof_pkg.sv
dof_recown_if.sv
dof_tmem_recown.sv
dof_recown_formal.sv
