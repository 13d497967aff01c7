// ============================================================================
// dld_ldpc_bind.sv : binds the LDPC checkers
// ============================================================================

bind dld_ldpc dld_ldpc_checker u_ldpc_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_enable          (cfg_rx.rx_enable),
    .ctrl_state_idle    (u_ctrl.state == 3'd0),
    .ldpc_demap_ready   (ldpc_demap_ready),
    .ldpc_outer_valid   (ldpc_outer_valid),
    .outer_ldpc_ready   (outer_ldpc_ready),
    .ldpc_outer_data    (ldpc_outer_data),
    .ldpc_demap_cw_done (ldpc_demap_cw_done),
    .ldpc_demap_cw_fail (ldpc_demap_cw_fail),
    .ldpc_ctrl_evt      (ldpc_ctrl_evt),
    .ldpc_ctrl_tbl_rdata(ldpc_ctrl_tbl_rdata),
    .tbl_req            (tbl_req),
    .app_wr_en          (app_wr_en),
    .app_wr_col         (app_wr_col),
    .app_wr_data        (app_wr_data),
    .load_wr_en         (load_wr_en),
    .iter_end           (iter_end),
    .iter_fail          (iter_fail),
    .flush              (flush),
    .q_wr_en            (q_wr_en),
    .q_wr_addr          (9'(q_wr_addr)),
    .q_rd_en            (q_rd_en),
    .q_rd_addr          (9'(q_rd_addr))
);

bind dld_ldpc_sched dld_ldpc_sched_checker u_sched_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .rd_grant(rd_grant),
    .rd_col  (rd_col),
    .rd_last (rd_last),
    .wr_en   (wr_en),
    .wr_col  (wr_col)
);
