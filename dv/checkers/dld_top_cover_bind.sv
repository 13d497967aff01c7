// ============================================================================
// dld_top_cover_bind.sv : binds the top-level cover points
// ============================================================================

bind dld_top dld_top_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .adc_rst_n        (adc_rst_n),
    .lock             (lock),
    .acq_status       (acq_ctrl_status),
    .acq_frame_start  (acq_ctrl_evt.frame_start),
    .eq_active_mode   (eq_ctrl_status.active_mode),
    .mode_refuse      (u_ctrl.regs_apb_refuse),
    .demap_accept     (u_demap.accept),
    .demap_frame_start(u_demap.tdi_demap_data.frame_start),
    .demap_in_codeword(u_demap.in_codeword),
    .demap_realign    (u_demap.realign),
    .demap_cw_end     (u_demap.accept && u_demap.supported && u_demap.cw_complete),
    .demap_cw_qam     (u_demap.cw_qam),
    .demap_cw_rate    (u_demap.cw_rate),
    .demap_evt        (demap_ctrl_evt),
    .ldpc_evt         (ldpc_ctrl_evt),
    .outer_evt        (outer_ctrl_evt),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .wr_open          (u_tdi.u_wr.outstanding != '0),
    .rd_open          (u_tdi.u_rd.outstanding != '0)
);
