// ============================================================================
// dld_outer_bind.sv : binds the outer decoder checker
// ============================================================================

bind dld_outer dld_outer_checker u_outer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ldpc_outer_valid(ldpc_outer_valid),
    .outer_ldpc_ready(outer_ldpc_ready),
    .ldpc_outer_data (ldpc_outer_data),
    .ts_data         (ts_data),
    .ts_valid        (ts_valid),
    .ts_start        (ts_start),
    .ts_error        (ts_error),
    .ts_ready        (ts_ready),
    .syn_step        (u_syn.step),
    .syn_cw_first_bit(u_syn.beat_q.cw_start && (u_syn.beat_idx_q == '0)),
    .syn_cut         (u_syn.cut),
    .syn_word_start  (u_syn.word_start),
    .syn_word_end    (u_syn.word_end),
    .syn_bank_q      (u_syn.bank_q),
    .buf_wr_en       (syn_buf_wr_en),
    .buf_wr_addr     (syn_buf_wr_addr),
    .buf_rd_en       (chien_buf_rd_en),
    .buf_rd_addr     (chien_buf_rd_addr),
    .alloc_q         (u_pkt.alloc_q),
    .held_q          (u_pkt.held_q),
    .locked_q        (u_pkt.locked_q),
    .suspect_q       (u_pkt.suspect_q),
    .drop_due_q      (u_pkt.drop_due_q),
    .search_q        (u_pkt.search_q),
    .search_phase_q  (u_pkt.search_phase_q),
    .visible_q       (u_tsout.visible_q)
);
