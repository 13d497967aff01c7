// ============================================================================
// dld_xform_bind.sv : checker binds for the transform engine unit
// ============================================================================

bind dld_xform dld_xform_checker u_xform_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_rx                (cfg_rx),
    .fring_fseq_frame_valid(fring_fseq_frame_valid),
    .fseq_fring_frame_ready(fseq_fring_frame_ready),
    .fring_fseq_frame      (fring_fseq_frame),
    .fseq_fring_release    (fseq_fring_release),
    .fseq_chest_step_valid (fseq_chest_step_valid),
    .fseq_hdrrm_step_valid (fseq_hdrrm_step_valid),
    .fseq_eq_step_valid    (fseq_eq_step_valid),
    .chest_fseq_done       (chest_fseq_done),
    .hdrrm_fseq_done       (hdrrm_fseq_done),
    .eq_fseq_done          (eq_fseq_done),
    .chest_xf_load_valid   (chest_xf_load_valid),
    .xf_chest_load_ready   (xf_chest_load_ready),
    .chest_xf_load_data    (chest_xf_load_data),
    .hdrrm_xf_load_valid   (hdrrm_xf_load_valid),
    .xf_hdrrm_load_ready   (xf_hdrrm_load_ready),
    .hdrrm_xf_load_data    (hdrrm_xf_load_data),
    .load_source           (load_source),
    .step_open             (u_fseq.wait_client),
    .step_client           (u_fseq.current_client),
    .output_open           (u_fseq.output_open)
);

bind dld_xf_engine dld_xform_engine_checker u_engine_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_done      (job_done),
    .engine_idle   (engine_idle),
    .result_exp    (result_exp),
    .load_abort    (load_abort),
    .load_valid    (load_valid),
    .load_ready    (load_ready),
    .load_data     (load_data),
    .rd_en         (rd_en),
    .rmw_out_valid (rmw_out_valid),
    .rmw_out_ready (rmw_out_ready),
    .rmw_out_data  (rmw_out_data),
    .rmw_in_valid  (rmw_in_valid),
    .rmw_in_ready  (rmw_in_ready),
    .rmw_in_data   (rmw_in_data),
    .rmw_mode      (state == ST_RMW),
    .rmw_pending   (rmw_pending),
    .rmw_push_ready(rmw_push_ready),
    .rmw_write     (rmw_write),
    .rmw_wr_addr   (rmw_wr_addr),
    .rmw_rd_addr   (rmw_rd_addr)
);

bind dld_xf_pass dld_xform_pass_checker u_pass_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_issue    (rd_issue),
    .wr_fire     (wr_fire),
    .first_block (dft7_valid || dft4_valid),
    .first_busy  (spread1_busy),
    .first_last  (spread1_ka == size_p - 1'b1),
    .second_block(dft9_valid || dft15_valid),
    .second_busy (spread2_busy),
    .second_last (spread2_kb == size_q - 1'b1),
    .dry         (cfg.dry),
    .scale_valid (out_valid[0]),
    .scale_in    (out_value_o1),
    .shift       (cfg.shift),
    .sum_valid   (out_valid[4]),
    .sum_re      (sum_re),
    .sum_im      (sum_im)
);
