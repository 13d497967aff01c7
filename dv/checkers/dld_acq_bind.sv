// ============================================================================
// dld_acq_bind.sv : binds the acquisition checkers
// ============================================================================

bind dld_acq dld_acq_checker u_acq_checker (.*);
bind dld_acq_path dld_acq_path_checker u_path_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .path_clear(path_clear),
    .corr_valid(corr_valid),
    .path_state(2'(path_state)),
    .path_count(path_count),
    .check_done(check_done)
);
