// ============================================================================
// dld_eq_cover_bind.sv : binds the equalizer cover point
// ============================================================================

bind dld_eq dld_eq_cover u_eq_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .si_done     (si_done),
    .active_valid(active_valid),
    .active_mode (active_mode),
    .frame_mode  (frame_mode)
);
