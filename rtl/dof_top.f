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
rtl/common/dof_rf_1r1w.sv
rtl/common/dof_fifo.sv
rtl/common/dof_skid.sv

// Units

// Top
rtl/dof_top.sv
