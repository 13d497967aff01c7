// ============================================================================
// dld_ldpc_cover_bind.sv : binds the decoder cover points
// ============================================================================

bind dld_ldpc dld_ldpc_cover u_ldpc_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ldpc_ctrl_evt(ldpc_ctrl_evt)
);
