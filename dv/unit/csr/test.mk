# Register block test

TEST_NAMES += csr
csr_TOP := dof_csr_tb
csr_SEEDS := 1 2 3
# Build without C++ optimization, because every seed runs in under a second at -O2
csr_OPT := -O0
csr_FILES := \
  rtl/pkg/dof_pkg.sv \
  rtl/if/dof_stream_if.sv \
  rtl/if/dof_job_if.sv \
  rtl/common/dof_fifo.sv \
  rtl/common/dof_skid.sv \
  rtl/common/dof_sp_ram.sv \
  rtl/common/dof_rf_1r1w.sv \
  rtl/chk/dof_fifo_chk.sv \
  rtl/chk/dof_skid_chk.sv \
  rtl/chk/dof_sp_ram_chk.sv \
  rtl/chk/dof_rf_1r1w_chk.sv \
  rtl/chk/dof_bind_common.sv \
  rtl/csr/dof_csr_axil.sv \
  rtl/csr/dof_csr_queue.sv \
  rtl/csr/dof_csr_errlog.sv \
  rtl/csr/dof_csr_pset.sv \
  rtl/csr/dof_csr_legal.sv \
  rtl/csr/dof_csr_ctx.sv \
  rtl/csr/dof_csr.sv \
  rtl/chk/dof_csr_chk.sv \
  rtl/chk/dof_bind_csr.sv \
  dv/unit/csr/dof_csr_tb.sv
