[tasks]
depth4
depth3
depth1
ram8

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang --top dof_fifo_formal -G DEPTH=4 dof_fifo.sv dof_rf_1r1w.sv dof_fifo_formal.sv
depth3: read_slang --top dof_fifo_formal -G DEPTH=3 dof_fifo.sv dof_rf_1r1w.sv dof_fifo_formal.sv
depth1: read_slang --top dof_fifo_formal -G DEPTH=1 dof_fifo.sv dof_rf_1r1w.sv dof_fifo_formal.sv
ram8: read_slang --top dof_fifo_formal -G DEPTH=8 -G WIDTH=520 dof_fifo.sv dof_rf_1r1w.sv dof_fifo_formal.sv
prep -top dof_fifo_formal

[files]
rtl/common/dof_fifo.sv
rtl/common/dof_rf_1r1w.sv
dv/formal/dof_fifo_formal.sv
