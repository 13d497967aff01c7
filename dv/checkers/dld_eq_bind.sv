// ============================================================================
// dld_eq_bind.sv : checker binds for the equalizer and deinterleaver
// ============================================================================

bind dld_eq dld_eq_checker u_eq_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .tbl_req           (tbl_req),
    .eq_ctrl_tbl_rdata (eq_ctrl_tbl_rdata),
    .fseq_eq_step_valid(fseq_eq_step_valid),
    .eq_fseq_done      (eq_fseq_done),
    .h_read_active     (h_read_active),
    .eq_xf_rd_en       (eq_xf_rd_en),
    .eq_xf_rd_addr     (eq_xf_rd_addr),
    .output_active     (output_active),
    .rmw_active        (rmw_active),
    .fdi_eq_valid      (fdi_eq_valid),
    .eq_fdi_valid      (eq_fdi_valid),
    .fdi_eq_ready      (fdi_eq_ready),
    .eq_fdi_sym        (eq_fdi_sym),
    .eq_fdi_disc       (eq_fdi_disc),
    .mmse_valid        (mmse_valid),
    .fifo_in_ready     (fifo_in_ready),
    .out_last_pushed   (last_pushed),
    .eq_xf_rmw_valid   (eq_xf_rmw_valid),
    .xf_eq_rmw_ready   (xf_eq_rmw_ready),
    .eq_xf_rmw_data    (eq_xf_rmw_data),
    .rmw_result_valid  (u_rmw.result_valid),
    .rmw_return_ready  (u_rmw.return_ready),
    .rmw_output_overlap(mmse_valid && output_active && rmw_active),
    .si_done           (si_done),
    .si_busy           (si_busy)
);

bind dld_fdi dld_fdi_checker u_fdi_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .tbl_req           (tbl_req),
    .fdi_ctrl_tbl_rdata(fdi_ctrl_tbl_rdata),
    .fdi_xf_rd_en      (fdi_xf_rd_en),
    .fdi_xf_rd_addr    (fdi_xf_rd_addr),
    .outstanding       (outstanding),
    .fdi_tdi_valid     (fdi_tdi_valid),
    .tdi_fdi_ready     (tdi_fdi_ready),
    .fdi_tdi_data      (fdi_tdi_data),
    .fdi_eq_ready      (fdi_eq_ready)
);

bind dld_eq_recip dld_eq_recip_checker #(
    .STAGES(STAGES)
) u_recip_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
