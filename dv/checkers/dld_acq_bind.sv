// ============================================================================
// dld_acq_bind.sv : binds the acquisition checkers
// ============================================================================

bind dld_acq dld_acq_checker u_acq_checker (
    .*,
    .timing_sign_used (u_timing.state == u_timing.TL_INTEG),
    .timing_sign_match(u_timing.error_sign == u_timing.error[$bits(u_timing.error)-1])
);
bind dld_acq_path dld_acq_path_checker u_path_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .path_clear(path_clear),
    .corr_valid(corr_valid),
    .path_state(2'(path_state)),
    .path_count(path_count),
    .check_done(check_done)
);
