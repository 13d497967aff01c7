// ============================================================================
// dld_top_cover_bind.sv : binds the top-level cover point counters
// ============================================================================

bind dld_top dld_top_cover u_top_cover (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .acq_ctrl_status   (acq_ctrl_status),
    .demap_accept      (u_demap.accept),
    .demap_supported   (u_demap.supported),
    .demap_cw_complete (u_demap.cw_complete),
    .demap_frame_start (u_demap.tdi_demap_data.frame_start),
    .demap_in_codeword (u_demap.in_codeword),
    .demap_realign     (u_demap.realign),
    .demap_cw_qam      (u_demap.cw_qam),
    .demap_cw_rate     (u_demap.cw_rate),
    .demap_phase_switch(demap_ctrl_evt.phase_switch),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .tdi_wr_open       (u_tdi.u_wr.outstanding != '0),
    .tdi_rd_open       (u_tdi.u_rd.outstanding != '0)
);
