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
bind dld_acq_corr dld_acq_corr_checker #(
    .WINDOW(WINDOW),
    .LANES (LANES)
) u_corr_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .ref_load (ref_load),
    .long_core(long_core),
    .ref_turn (ref_turn),
    .row_read (state == CR_ROWS),
    .row      (row),
    .row_valid(row_valid)
);
