// ============================================================================
// dld_tdi_cover_bind.sv : binds the deinterleaver cover points
// ============================================================================

bind dld_tdi dld_tdi_cover u_tdi_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .wr_open      (u_wr.outstanding != '0),
    .rd_open      (u_rd.outstanding != '0)
);
