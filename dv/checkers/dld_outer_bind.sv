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
    .alloc_q         (u_pkt.alloc_q),
    .visible_q       (u_tsout.visible_q)
);
