// ============================================================================
// dld_ctrl_cover_bind.sv : binds the control cover point
// ============================================================================

bind dld_ctrl dld_ctrl_cover u_ctrl_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_apb_refuse(regs_apb_refuse)
);
