// ============================================================================
// dld_tb_bind.sv : stream recorders bound into the top level
// ============================================================================

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_fe_acq_t)),
    .NAME ("fe_acq")
) u_record_fe_acq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fe_acq_valid),
    .ready(1'b1),
    .data (fe_acq_data)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_eq_tdi_t)),
    .NAME ("fdi_tdi")
) u_record_fdi_tdi (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fdi_tdi_valid),
    .ready(tdi_fdi_ready),
    .data (fdi_tdi_data)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_tdi_demap_t)),
    .NAME ("tdi_demap")
) u_record_tdi_demap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tdi_demap_valid),
    .ready(demap_tdi_ready),
    .data (tdi_demap_data)
);
