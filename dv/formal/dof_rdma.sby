[tasks]
prove
space
cover

[options]
prove: mode prove
prove: depth 4
space: mode bmc
space: depth 16
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang --top dof_rdma_formal -f files.f
space: read_slang --top dof_rdma_formal -D DOF_FORMAL_SPACE -f files.f
cover: read_slang --top dof_rdma_formal -D DOF_FORMAL_COVER -f files.f
prep

[files]
rtl/pkg/dof_pkg.sv
rtl/common/dof_fifo.sv
rtl/rdma/dof_rdma_pkg.sv
rtl/rdma/dof_rdma_burst.sv
rtl/rdma/dof_rdma_tag.sv
dv/formal/dof_rdma_formal.sv

[file files.f]
dof_pkg.sv
dof_fifo.sv
dof_rdma_pkg.sv
dof_rdma_burst.sv
dof_rdma_tag.sv
dof_rdma_formal.sv
