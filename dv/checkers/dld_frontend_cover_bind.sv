// ============================================================================
// dld_frontend_cover_bind.sv : binds the front end cover points
// ============================================================================

bind dld_frontend dld_frontend_cover u_frontend_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .adc_rst_n(adc_rst_n)
);
