// ============================================================================
// dld_xform.sv : transform engine unit top
// ============================================================================

module dld_xform
  import dld_pkg::*;
  import dld_xform_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input dld_cfg_rx_t cfg_rx,

    // Frame ring and sequencer
    input  logic            fring_fseq_frame_valid,
    output logic            fseq_fring_frame_ready,
    input  dld_ring_frame_t fring_fseq_frame,
    output logic            fseq_fring_release,
    output dld_ring_frame_t fseq_all_frame,
    output logic            fseq_chest_step_valid,
    output dld_ch_step_e    fseq_chest_step,
    input  logic            chest_fseq_done,
    output logic            fseq_hdrrm_step_valid,
    output dld_hr_step_e    fseq_hdrrm_step,
    input  logic            hdrrm_fseq_done,
    output logic            fseq_eq_step_valid,
    output dld_eq_step_e    fseq_eq_step,
    input  logic            eq_fseq_done,

    // Load ports
    input  logic         chest_xf_load_valid,
    output logic         xf_chest_load_ready,
    input  dld_xf_load_t chest_xf_load_data,
    input  dld_exp_t     chest_xf_load_exp,
    input  logic         hdrrm_xf_load_valid,
    output logic         xf_hdrrm_load_ready,
    input  dld_xf_load_t hdrrm_xf_load_data,
    input  dld_exp_t     hdrrm_xf_load_exp,

    // Read port
    input  logic           hdrrm_xf_rd_en,
    input  dld_body_addr_t hdrrm_xf_rd_addr,
    input  logic           eq_xf_rd_en,
    input  dld_body_addr_t eq_xf_rd_addr,
    input  logic           fdi_xf_rd_en,
    input  dld_body_addr_t fdi_xf_rd_addr,
    output dld_cplx16_t    xf_all_rd_data,
    output dld_exp_t       xf_all_result_exp,

    // Read-modify-write with eq
    output logic        xf_eq_rmw_valid,
    input  logic        eq_xf_rmw_ready,
    output dld_xf_rmw_t xf_eq_rmw_data,
    input  logic        eq_xf_rmw_valid,
    output logic        xf_eq_rmw_ready,
    input  dld_xf_rmw_t eq_xf_rmw_data,

    output logic xform_ctrl_idle
);

  logic           job_valid;
  dld_xf_op_e     job_op;
  logic           job_load;
  logic           job_done;
  logic           engine_idle;
  logic           fseq_idle;
  dld_xf_client_e load_source;
  dld_xf_grant_e  read_grant;
  logic           load_valid;
  logic           load_ready;
  dld_xf_load_t   load_data;
  dld_exp_t       load_exp;
  logic           rd_en;
  dld_body_addr_t rd_addr;

  dld_xf_fseq #(
      .SMALL(SMALL)
  ) u_fseq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_rx                (cfg_rx),
      .fring_fseq_frame_valid(fring_fseq_frame_valid),
      .fseq_fring_frame_ready(fseq_fring_frame_ready),
      .fring_fseq_frame      (fring_fseq_frame),
      .fseq_fring_release    (fseq_fring_release),
      .fseq_all_frame        (fseq_all_frame),
      .fseq_chest_step_valid (fseq_chest_step_valid),
      .fseq_chest_step       (fseq_chest_step),
      .chest_fseq_done       (chest_fseq_done),
      .fseq_hdrrm_step_valid (fseq_hdrrm_step_valid),
      .fseq_hdrrm_step       (fseq_hdrrm_step),
      .hdrrm_fseq_done       (hdrrm_fseq_done),
      .fseq_eq_step_valid    (fseq_eq_step_valid),
      .fseq_eq_step          (fseq_eq_step),
      .eq_fseq_done          (eq_fseq_done),
      .job_valid             (job_valid),
      .job_op                (job_op),
      .job_load              (job_load),
      .job_done              (job_done),
      .engine_idle           (engine_idle),
      .load_source           (load_source),
      .read_grant            (read_grant),
      .fseq_idle             (fseq_idle)
  );

  dld_xf_mux u_mux (
      .load_source        (load_source),
      .read_grant         (read_grant),
      .chest_xf_load_valid(chest_xf_load_valid),
      .xf_chest_load_ready(xf_chest_load_ready),
      .chest_xf_load_data (chest_xf_load_data),
      .chest_xf_load_exp  (chest_xf_load_exp),
      .hdrrm_xf_load_valid(hdrrm_xf_load_valid),
      .xf_hdrrm_load_ready(xf_hdrrm_load_ready),
      .hdrrm_xf_load_data (hdrrm_xf_load_data),
      .hdrrm_xf_load_exp  (hdrrm_xf_load_exp),
      .hdrrm_xf_rd_en     (hdrrm_xf_rd_en),
      .hdrrm_xf_rd_addr   (hdrrm_xf_rd_addr),
      .eq_xf_rd_en        (eq_xf_rd_en),
      .eq_xf_rd_addr      (eq_xf_rd_addr),
      .fdi_xf_rd_en       (fdi_xf_rd_en),
      .fdi_xf_rd_addr     (fdi_xf_rd_addr),
      .load_valid         (load_valid),
      .load_ready         (load_ready),
      .load_data          (load_data),
      .load_exp           (load_exp),
      .rd_en              (rd_en),
      .rd_addr            (rd_addr)
  );

  dld_xf_engine u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_op       (job_op),
      .job_load     (job_load),
      .load_abort   (!cfg_rx.rx_enable),
      .job_done     (job_done),
      .engine_idle  (engine_idle),
      .result_exp   (xf_all_result_exp),
      .load_valid   (load_valid),
      .load_ready   (load_ready),
      .load_data    (load_data),
      .load_exp     (load_exp),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .rd_data      (xf_all_rd_data),
      .rmw_out_valid(xf_eq_rmw_valid),
      .rmw_out_ready(eq_xf_rmw_ready),
      .rmw_out_data (xf_eq_rmw_data),
      .rmw_in_valid (eq_xf_rmw_valid),
      .rmw_in_ready (xf_eq_rmw_ready),
      .rmw_in_data  (eq_xf_rmw_data)
  );

  assign xform_ctrl_idle = fseq_idle && engine_idle;

endmodule
