// Common block checkers
rtl/chk/dof_sp_ram_chk.sv
rtl/chk/dof_rf_1r1w_chk.sv
rtl/chk/dof_fifo_chk.sv
rtl/chk/dof_skid_chk.sv
rtl/chk/dof_bind_common.sv

// Unit checkers
rtl/chk/dof_csr_chk.sv
rtl/chk/dof_bind_csr.sv
rtl/chk/dof_wdma_chk.sv
rtl/chk/dof_bind_wdma.sv
rtl/chk/dof_rdma_chk.sv
rtl/chk/dof_bind_rdma.sv
rtl/chk/dof_sor_lag_chk.sv
rtl/chk/dof_sor_stage_chk.sv
rtl/chk/dof_sor_chk.sv
rtl/chk/dof_bind_sor.sv
rtl/chk/dof_lvl_chk.sv
rtl/chk/dof_out_chk.sv
rtl/chk/dof_bind_lvl_out.sv
rtl/chk/dof_tile_chk.sv
rtl/chk/dof_tmem_chk.sv
rtl/chk/dof_bind_tile_tmem.sv
rtl/chk/dof_pyr_chk.sv
rtl/chk/dof_bind_pyr.sv
rtl/chk/dof_warp_chk.sv
rtl/chk/dof_bind_warp.sv
rtl/chk/dof_cown_chk.sv
rtl/chk/dof_bind_cown.sv
rtl/chk/dof_tmem_coarse_chk.sv
rtl/chk/dof_bind_tmem_coarse.sv
rtl/chk/dof_fbring_chk.sv
rtl/chk/dof_bind_fbring.sv
