// ============================================================================
// dld_demap_cover_bind.sv : binds the demapper cover points
// ============================================================================

bind dld_demap dld_demap_cover u_demap_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept        (accept),
    .frame_start   (tdi_demap_data.frame_start),
    .supported     (supported),
    .in_codeword   (in_codeword),
    .realign       (realign),
    .cw_complete   (cw_complete),
    .cw_qam        (cw_qam),
    .cw_rate       (cw_rate),
    .demap_ctrl_evt(demap_ctrl_evt)
);
