// ============================================================================
// dld_demap_bind.sv : checker bind for the demapper
// ============================================================================

bind dld_demap dld_demap_checker #(
    .SMALL(SMALL)
) u_demap_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_enable       (cfg_rx.rx_enable),
    .demap_tdi_ready (demap_tdi_ready),
    .demap_ldpc_valid(demap_ldpc_valid),
    .ldpc_demap_ready(ldpc_demap_ready),
    .demap_ldpc_data (demap_ldpc_data),
    .slot_count      (slot_count),
    .ldpc_demap_cw_done(ldpc_demap_cw_done),
    .demap_ctrl_idle (demap_ctrl_idle)
);
