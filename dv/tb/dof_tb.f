// Testbench sources, after the design's own lists
rtl/chk/dof_axi_chk.sv
rtl/chk/dof_axil_chk.sv
dv/tb/dof_tb_bind.sv
dv/tb/dof_tb_axi_mem.sv
dv/tb/dof_tb_axil_drv.sv
dv/tb/dof_tb.sv
dv/tb/dof_tb_dpi.cpp
