// Read DMA checker bind

bind dof_rdma dof_rdma_chk #(
    .DEPTH(dof_rdma_pkg::BUFFER_DEPTH)
) u_rdma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (job.abort),
    .rdma_idle    (job.rdma_idle),
    .cmd_valid    (cmd.valid),
    .cmd_ready    (cmd.ready),
    .cmd_data     (cmd_data),
    .beat_valid   (beat.valid),
    .beat_ready   (beat.ready),
    .beat_data    (beat_data),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .burst_load   (burst_load),
    .retire       (u_tag.retire),
    .inflight     (u_tag.inflight),
    .slots_free   (u_burst.slots_free),
    .buffer_re    (buffer_re)
);
