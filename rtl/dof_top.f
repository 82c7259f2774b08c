// Package and interfaces
rtl/pkg/dof_pkg.sv
rtl/if/dof_stream_if.sv
rtl/if/dof_job_if.sv
rtl/if/dof_pass_if.sv
rtl/if/dof_bank_if.sv
rtl/if/dof_mem_port_if.sv
rtl/if/dof_recown_if.sv

// Common blocks
rtl/common/dof_sp_ram.sv
rtl/common/dof_sp_ram_staged.sv
rtl/common/dof_rf_1r1w.sv
rtl/common/dof_fifo.sv
rtl/common/dof_skid.sv
rtl/common/dof_stream_split.sv
rtl/common/dof_stream_merge.sv

// Units
rtl/csr/dof_csr_axil.sv
rtl/csr/dof_csr_errlog.sv
rtl/csr/dof_csr_legal.sv
rtl/csr/dof_csr_pset.sv
rtl/csr/dof_csr_ctx.sv
rtl/csr/dof_csr_queue.sv
rtl/csr/dof_csr.sv
rtl/rdma/dof_rdma_pkg.sv
rtl/rdma/dof_rdma_burst.sv
rtl/rdma/dof_rdma_tag.sv
rtl/rdma/dof_rdma_align.sv
rtl/rdma/dof_rdma.sv
rtl/tile/dof_tile_geom.sv
rtl/tile/dof_tile_seq.sv
rtl/tile/dof_tile_frame_wr.sv
rtl/tile/dof_tile_prior_wr.sv
rtl/tile/dof_tile_prior_coarse.sv
rtl/tile/dof_tile.sv
rtl/tmem/dof_tmem_frames.sv
rtl/tmem/dof_tmem_reader.sv
rtl/tmem/dof_tmem_rec.sv
rtl/tmem/dof_tmem_recown.sv
rtl/tmem/dof_tmem_coarse_flow.sv
rtl/tmem/dof_tmem_coarse_grad.sv
rtl/tmem/dof_tmem_coarse.sv
rtl/tmem/dof_tmem.sv
rtl/pyr/dof_pyr_rcp_rom.sv
rtl/pyr/dof_pyr_norm.sv
rtl/pyr/dof_pyr_row.sv
rtl/pyr/dof_pyr_col.sv
rtl/pyr/dof_pyr_level.sv
rtl/pyr/dof_pyr.sv
rtl/warp/dof_warp_plain.sv
rtl/warp/dof_warp_sample.sv
rtl/warp/dof_warp_path.sv
rtl/warp/dof_warp.sv
rtl/grad/dof_grad_seed_rom.sv
rtl/grad/dof_grad_pe.sv
rtl/grad/dof_grad.sv
rtl/sor/dof_sor_pkg.sv
rtl/sor/dof_sor_pe.sv
rtl/sor/dof_sor_sum.sv
rtl/sor/dof_sor_meas.sv
rtl/sor/dof_sor_lag.sv
rtl/sor/dof_sor_stage.sv
rtl/sor/dof_sor.sv
rtl/lvl/dof_lvl_raster_walk.sv
rtl/lvl/dof_lvl_upsample.sv
rtl/lvl/dof_lvl_source.sv
rtl/lvl/dof_lvl.sv
rtl/out/dof_out_former.sv
rtl/out/dof_out_address.sv
rtl/out/dof_out_fbcheck.sv
rtl/out/dof_out_stats.sv
rtl/out/dof_out_fbfetch.sv
rtl/out/dof_out_fbring.sv
rtl/out/dof_out_drain.sv
rtl/out/dof_out.sv
rtl/wdma/dof_wdma.sv

// Top
rtl/dof_top.sv
