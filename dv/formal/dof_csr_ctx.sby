# Camera contexts
# The prove task is unbounded (k-induction) over dof_csr_ctx at the package's size, four cameras
# with every field at full width, with every request free in every cycle: a context changes only
# at an update, an invalidation or a reset, an invalidation meeting an update leaves the update's
# fields and the valid bit clear, and a resolution reads the context as the last update or
# invalidation before its cycle left it.

[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
prove: smtbmc yices

[script]
read_slang -D FORMAL --top dof_csr_ctx_formal -f files.f
prep -top dof_csr_ctx_formal

[files]
rtl/pkg/dof_pkg.sv
rtl/csr/dof_csr_ctx.sv
dv/formal/dof_csr_ctx_formal.sv

[file files.f]
dof_pkg.sv
dof_csr_ctx.sv
dof_csr_ctx_formal.sv
