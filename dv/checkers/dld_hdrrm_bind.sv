// ============================================================================
// dld_hdrrm_bind.sv : binds the header removal checker
// ============================================================================

bind dld_hdrrm dld_hdrrm_checker u_hdrrm_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rx_enable                (cfg_rx.rx_enable),
    .fseq_hdrrm_step_valid    (fseq_hdrrm_step_valid),
    .hdrrm_fseq_done          (hdrrm_fseq_done),
    .hdrrm_ctrl_idle          (hdrrm_ctrl_idle),
    .hdrrm_fring_rd_valid     (hdrrm_fring_rd_valid),
    .fring_hdrrm_rd_ready     (fring_hdrrm_rd_ready),
    .hdrrm_fring_rd_addr      (hdrrm_fring_rd_addr),
    .fring_hdrrm_rd_data_valid(fring_hdrrm_rd_data_valid),
    .outstanding              (outstanding),
    .fifo_push                (fring_hdrrm_rd_data_valid && (state == HR_STREAM)),
    .fifo_in_ready            (fifo_in_ready),
    .chest_hdrrm_tap_valid    (chest_hdrrm_tap_valid),
    .hdrrm_chest_tap_ready    (hdrrm_chest_tap_ready),
    .chest_hdrrm_tap          (chest_hdrrm_tap),
    .list_full                (list_full),
    .tap_wr_idx               (tap_wr_idx),
    .hdrrm_xf_load_valid      (hdrrm_xf_load_valid),
    .xf_hdrrm_load_ready      (xf_hdrrm_load_ready),
    .hdrrm_xf_load_data       (hdrrm_xf_load_data),
    .hdrrm_chest_win_valid    (hdrrm_chest_win_valid),
    .chest_hdrrm_win_ready    (chest_hdrrm_win_ready),
    .hdrrm_chest_win_data     (hdrrm_chest_win_data),
    .hdrrm_xf_rd_en           (hdrrm_xf_rd_en),
    .rot_form                 (u_rot.enable && u_rot.s3_valid),
    .rot_turn_high            ({u_rot.turn_high_re, u_rot.turn_high_im}),
    .rot_turn_same            ({u_rot.turn_same_re, u_rot.turn_same_im}),
    .rot_turn_cross           ({u_rot.turn_cross_re, u_rot.turn_cross_im})
);
