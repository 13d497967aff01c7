// ============================================================================
// dld_frontend_bind.sv : binds the front end checkers
// ============================================================================

bind dld_frontend dld_frontend_checker u_frontend_checker (
    .dsp_rst_n        (dsp_rst_n),
    .farrow_copy_used (1'b1),
    .farrow_copy_match(u_farrow.mul_factor_im == u_farrow.mul_factor),
    .rrc_fill         (u_rrc.fill),
    .*
);

bind dld_fe_cdc dld_fe_cdc_checker u_cdc_checker (.*);
