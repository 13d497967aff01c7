// ============================================================================
// dld_tdi_bind.sv : binds the time deinterleaver checker
// ============================================================================

bind dld_tdi dld_tdi_checker #(
    .BURST_BEATS (BURST_BEATS),
    .BRANCH_COUNT(BRANCH_COUNT),
    .M_MAX       (M_MAX)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .rx_enable        (cfg_rx.rx_enable),
    .fdi_tdi_valid    (fdi_tdi_valid),
    .tdi_fdi_ready    (tdi_fdi_ready),
    .tdi_demap_valid  (tdi_demap_valid),
    .demap_tdi_ready  (demap_tdi_ready),
    .tdi_demap_data   (tdi_demap_data),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .state            (state),
    .tdi_ctrl_idle    (tdi_ctrl_idle),
    .wr_outstanding   (u_wr.outstanding),
    .rd_outstanding   (u_rd.outstanding),
    .wr_queue_valid   (u_wr.bq_valid),
    .rd_queue_valid   (u_rd.rq_valid),
    .wr_quiet         (wr_quiet),
    .rd_quiet         (rd_quiet),
    .out_push         (s2_valid),
    .out_push_ready   (out_in_ready),
    .wdata_push       (u_wr.fetch_pending),
    .wdata_push_ready (u_wr.wdata_in_ready),
    .bq_push          (u_wr.aw_load),
    .bq_push_ready    (u_wr.bq_in_ready),
    .wq_push          (u_wr.aw_load),
    .wq_push_ready    (u_wr.wq_in_ready),
    .rq_push          (u_rd.ar_load),
    .rq_push_ready    (u_rd.rq_in_ready),
    .wretry_push      (u_wr.b_retry),
    .wretry_push_ready(u_wr.retry_in_ready),
    .rretry_push      (u_rd.r_retry),
    .rretry_push_ready(u_rd.retry_in_ready),
    .modeq_push       (modeq_push),
    .modeq_push_ready (modeq_in_ready),
    .clear            (clear),
    .wr_commit_valid  (wr_commit_valid),
    .wr_commit_branch (6'(wr_commit_branch)),
    .rd_done_valid    (rd_done_valid),
    .rd_done_branch   (6'(rd_done_branch)),
    .rd_beat_last     (int'(u_rd.r_beat_index) == BURST_BEATS - 1)
);

bind dld_tdi dld_tdi_order_checker #(
    .BRANCH_COUNT(BRANCH_COUNT),
    .FRAME_LEN   (FRAME_LEN)
) u_order_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state),
    .accept         (u_ctrl.accept),
    .m_value        (u_ctrl.m_value),
    .tdi_demap_valid(tdi_demap_valid),
    .demap_tdi_ready(demap_tdi_ready),
    .tdi_demap_data (tdi_demap_data)
);
