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

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_acq_ring_t)),
    .NAME ("acq_ring")
) u_record_acq_ring (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(acq_ring_valid),
    .ready(1'b1),
    .data (acq_ring_data)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_ring_frame_t)),
    .NAME ("fring_fseq")
) u_record_fring_fseq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fring_fseq_frame_valid),
    .ready(fseq_fring_frame_ready),
    .data (fring_fseq_frame)
);

bind dld_top dld_stream_recorder #(
    .WIDTH(1),
    .NAME ("fseq_fring_release")
) u_record_release (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fseq_fring_release),
    .ready(1'b1),
    .data (1'b1)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_demap_ldpc_t)),
    .NAME ("demap_ldpc")
) u_record_demap_ldpc (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(demap_ldpc_valid),
    .ready(ldpc_demap_ready),
    .data (demap_ldpc_data)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_ldpc_outer_t)),
    .NAME ("ldpc_outer")
) u_record_ldpc_outer (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ldpc_outer_valid),
    .ready(outer_ldpc_ready),
    .data (ldpc_outer_data)
);

bind dld_top dld_change_recorder #(
    .WIDTH($bits(dld_pkg::dld_acq_fe_ctl_t)),
    .NAME ("acq_fe_ctl")
) u_record_acq_fe_ctl (
    .clk  (clk),
    .rst_n(rst_n),
    .data (acq_fe_ctl)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_tap_t)),
    .NAME ("chest_hdrrm_tap")
) u_record_chest_hdrrm_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(chest_hdrrm_tap_valid),
    .ready(hdrrm_chest_tap_ready),
    .data (chest_hdrrm_tap)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_xf_load_t)),
    .NAME ("hdrrm_xf_load")
) u_record_hdrrm_xf_load (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(hdrrm_xf_load_valid),
    .ready(xf_hdrrm_load_ready),
    .data (hdrrm_xf_load_data)
);

bind dld_top dld_stream_recorder #(
    .WIDTH($bits(dld_pkg::dld_xf_load_t)),
    .NAME ("chest_xf_load")
) u_record_chest_xf_load (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(chest_xf_load_valid),
    .ready(xf_chest_load_ready),
    .data (chest_xf_load_data)
);
