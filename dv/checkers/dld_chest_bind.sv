// ============================================================================
// dld_chest_bind.sv : binds the channel estimator checker
// ============================================================================

bind dld_chest dld_chest_checker u_chest_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rx_enable                (cfg_rx.rx_enable),
    .fseq_chest_step_valid    (fseq_chest_step_valid),
    .chest_fseq_done          (chest_fseq_done),
    .chest_ctrl_idle          (chest_ctrl_idle),
    .chest_fring_rd_valid     (chest_fring_rd_valid),
    .fring_chest_rd_ready     (fring_chest_rd_ready),
    .chest_fring_rd_addr      (chest_fring_rd_addr),
    .fring_chest_rd_data_valid(fring_chest_rd_data_valid),
    .outstanding              (outstanding),
    .chest_hdrrm_tap_valid    (chest_hdrrm_tap_valid),
    .hdrrm_chest_tap_ready    (hdrrm_chest_tap_ready),
    .chest_hdrrm_tap          (chest_hdrrm_tap),
    .chest_xf_load_valid      (chest_xf_load_valid),
    .xf_chest_load_ready      (xf_chest_load_ready),
    .chest_xf_load_data       (chest_xf_load_data),
    .cand_count               (cand_count),
    .noise_scale              (u_noise.scale),
    .noise_recip              (u_noise.window.recip),
    .noise_recip_copy         (u_noise.recip_copy),
    .noise_acc_valid          (u_noise.acc_valid),
    .noise_acc_bit            (u_noise.acc_bit),
    .noise_acc_bit_im         (u_noise.acc_bit_im),
    .corr_res_valid           (corr_res_valid),
    .gsum_wr                  (cancel_corr_wr_en),
    .cancel_rd                (cancel_corr_rd_en),
    .corr_running             (u_corr.running),
    .corr_sample_valid        (u_corr.sample_valid),
    .corr_run_last            (u_corr.group_end && u_corr.group_last)
);
