// ============================================================================
// dld_frontend_bind.sv : binds the front end checkers
// ============================================================================

bind dld_frontend dld_frontend_checker u_frontend_checker (
    .dsp_rst_n(dsp_rst_n),
    .*
);

bind dld_fe_cdc dld_fe_cdc_checker u_cdc_checker (.*);
