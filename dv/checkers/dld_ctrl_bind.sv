// ============================================================================
// dld_ctrl_bind.sv : binds the control unit checker
// ============================================================================

bind dld_ctrl dld_ctrl_checker u_ctrl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pready          (pready),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .ctrl_all_tbl_req(ctrl_all_tbl_req),
    .tbl_open        (regs_tbl_open),
    .irq             (irq),
    .irq_status_q    (u_stats.irq_status_q),
    .irq_enable_q    (u_stats.irq_enable_q),
    .clear_one_q     (u_stats.clear_one_q),
    .clear_index_q   (u_stats.clear_index_q)
);
