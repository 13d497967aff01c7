// ============================================================================
// dld_outer_cover_bind.sv : binds the outer decoder cover points
// ============================================================================

bind dld_outer dld_outer_cover u_outer_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .outer_ctrl_evt(outer_ctrl_evt)
);
