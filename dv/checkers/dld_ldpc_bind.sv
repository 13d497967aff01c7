// ============================================================================
// dld_ldpc_bind.sv : binds the LDPC checkers
// ============================================================================

bind dld_ldpc dld_ldpc_checker #(
    .CHUNKS(CHUNKS)
) u_ldpc_checker (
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
    .q_rd_addr          (9'(q_rd_addr)),
    .upd_en             (upd_en),
    .upd_bank           (upd_bank),
    .upd_chunk          (4'(upd_chunk)),
    .upd_first          (upd_first),
    .rows_rd_en         (u_write.active),
    .rows_rd_bank       (rows_bank),
    .rows_rd_chunk      (4'(rows_chunk)),
    .write_s1_valid     (u_write.tok_s1.valid),
    .write_s1_first     (u_write.tok_s1.first),
    .write_s1_chunk     (4'(u_write.tok_s1.chunk)),
    .write_s1_bank      (u_write.tok_s1.bank),
    .rows_release       (u_write.bank_release),
    .app_rd_en          (app_rd_en),
    .read_s1_valid      (u_read.tok_s1.valid),
    .read_s1_chunk      (4'(u_read.tok_s1.chunk)),
    .write_s2_valid     (u_write.tok_s2.valid),
    .write_s2_chunk     (4'(u_write.tok_s2.chunk)),
    .write_s3_valid     (u_write.tok_s3.valid)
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
