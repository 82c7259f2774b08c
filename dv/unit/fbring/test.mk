# Check ring test

TEST_NAMES += fbring
fbring_TOP := dof_fbring_tb
fbring_SEEDS := 1 2 3
fbring_FILES := \
  rtl/pkg/dof_pkg.sv \
  rtl/if/dof_stream_if.sv \
  rtl/common/dof_rf_1r1w.sv \
  rtl/chk/dof_rf_1r1w_chk.sv \
  rtl/out/dof_out_address.sv \
  rtl/out/dof_out_fbfetch.sv \
  rtl/out/dof_out_fbring.sv \
  rtl/chk/dof_fbring_chk.sv \
  rtl/chk/dof_bind_fbring.sv \
  dv/unit/fbring/dof_fbring_tb.sv
