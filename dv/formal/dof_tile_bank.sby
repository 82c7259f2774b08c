[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 110

[engines]
smtbmc yices

[script]
read_slang --top dof_tile_bank_formal -f files.f
prep

[files]
rtl/pkg/dof_pkg.sv
rtl/if/dof_stream_if.sv
rtl/if/dof_bank_if.sv
rtl/tile/dof_tile_geom.sv
rtl/tile/dof_tile_seq.sv
dv/formal/dof_tile_bank_formal.sv

[file files.f]
dof_pkg.sv
dof_stream_if.sv
dof_bank_if.sv
dof_tile_geom.sv
dof_tile_seq.sv
dof_tile_bank_formal.sv
