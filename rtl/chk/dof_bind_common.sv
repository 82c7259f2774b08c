// Common block checker binds

bind dof_sp_ram dof_sp_ram_chk #(
    .DEPTH(DEPTH)
) u_sp_ram_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind dof_rf_1r1w dof_rf_1r1w_chk #(
    .DEPTH(DEPTH)
) u_rf_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

bind dof_fifo dof_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind dof_skid dof_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
