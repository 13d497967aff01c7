// ============================================================================
// dld_acq_cover_bind.sv : binds the acquisition cover points
// ============================================================================

bind dld_acq dld_acq_cover u_acq_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .acq_ctrl_status(acq_ctrl_status)
);
