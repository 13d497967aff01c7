// ============================================================================
// dld_tdi_visit_bind.sv : binds the visit arithmetic checker
// ============================================================================

bind dld_tdi dld_tdi_visit_checker #(
    .BRANCH_COUNT(BRANCH_COUNT),
    .BURST_BEATS (BURST_BEATS),
    .M_MAX       (M_MAX),
    .LOCAL_MAX   (LOCAL_MAX)
) u_visit_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .arm           (state == ST_ARM),
    .clear         (clear),
    .accept        (accept),
    .m_value       (m_value),
    .cur_round     (u_visit.cur_round),
    .cur_ahead     (u_visit.cur_ahead),
    .cur_depth     (u_visit.cur_depth),
    .cur_branch    (cur_branch),
    .cur_filled    (cur_filled),
    .pre_write     (pre_write),
    .pre_local     (pre_local),
    .pre_wr_rbuf   (pre_wr_rbuf),
    .pre_src       (pre_src),
    .pre_wr_row    (pre_wr_row),
    .pre_wr_lane   (pre_wr_lane),
    .pre_rd_row    (pre_rd_row),
    .pre_rd_lane   (pre_rd_lane),
    .branch_wr_word(branch_wr_word),
    .branch_wr_half(branch_wr_half),
    .branch_rd_word(branch_rd_word)
);
