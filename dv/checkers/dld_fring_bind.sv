// ============================================================================
// dld_fring_bind.sv : binds the frame ring checker
// ============================================================================

bind dld_fring dld_fring_checker u_fring_checker (.*);
