// ============================================================================
// dld_top.sv : DTMB demodulator top level
// ============================================================================

module dld_top
  import dld_pkg::*;
#(
`ifdef DLD_SMALL
  parameter bit          SMALL      = 1'b1,
`else
  parameter bit          SMALL      = 1'b0,
`endif
  // Lane counts, set per build in its file list
  parameter int unsigned LDPC_LANES = `DLD_LDPC_LANES,
  parameter int unsigned AXI_ID_W   = 4
) (
  // Clocks and resets
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  adc_clk,
  input  logic                  adc_rst_n,

  // Tuner samples
  input  logic                  adc_valid,
  input  logic [ADC_W-1:0]      adc_i,
  input  logic [ADC_W-1:0]      adc_q,

  // APB4 slave
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [APB_DATA_W-1:0] pwdata,
  input  logic [3:0]            pstrb,
  input  logic [2:0]            pprot,
  output logic                  pready,
  output logic [APB_DATA_W-1:0] prdata,
  output logic                  pslverr,

  // AXI4 master, write address
  output logic [AXI_ID_W-1:0]   m_axi_awid,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [7:0]            m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic                  m_axi_awlock,
  output logic [3:0]            m_axi_awcache,
  output logic [2:0]            m_axi_awprot,
  output logic [3:0]            m_axi_awqos,
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,

  // AXI4 master, write data
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,

  // AXI4 master, write response
  input  logic [AXI_ID_W-1:0]   m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,

  // AXI4 master, read address
  output logic [AXI_ID_W-1:0]   m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [7:0]            m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic                  m_axi_arlock,
  output logic [3:0]            m_axi_arcache,
  output logic [2:0]            m_axi_arprot,
  output logic [3:0]            m_axi_arqos,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,

  // AXI4 master, read data
  input  logic [AXI_ID_W-1:0]   m_axi_rid,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,

  // Transport stream
  output logic [7:0]            ts_data,
  output logic                  ts_valid,
  output logic                  ts_start,
  output logic                  ts_error,
  input  logic                  ts_ready,

  // Status
  output logic                  irq,
  output logic                  lock
);

  // ==========================================================================
  // Core reset
  // ==========================================================================
  logic core_rst_n;

  dld_rst_sync u_core_rst_sync (
    .clk       (clk),
    .rst_n_in  (rst_n),
    .rst_n_out (core_rst_n)
  );

  // ==========================================================================
  // Control buses
  // ==========================================================================
  dld_cfg_t          ctrl_all_cfg;
  dld_tbl_req_t      ctrl_all_tbl_req;
  logic [31:0]       fe_ctrl_tbl_rdata;
  logic [31:0]       acq_ctrl_tbl_rdata;
  logic [31:0]       eq_ctrl_tbl_rdata;
  logic [31:0]       fdi_ctrl_tbl_rdata;
  logic [31:0]       demap_ctrl_tbl_rdata;
  logic [31:0]       ldpc_ctrl_tbl_rdata;
  logic [31:0]       outer_ctrl_tbl_rdata;

  dld_fe_evt_t       fe_ctrl_evt;
  dld_fe_evt_t       fe_acq_evt;
  logic [11:0]       fe_acq_gain;
  logic [11:0]       fe_ctrl_agc_gain;
  dld_acq_evt_t      acq_ctrl_evt;
  logic              ctrl_acq_relock;
  dld_acq_status_t   acq_ctrl_status;
  dld_chest_evt_t    chest_ctrl_evt;
  dld_chest_status_t chest_ctrl_status;
  dld_eq_evt_t       eq_ctrl_evt;
  dld_eq_status_t    eq_ctrl_status;
  dld_tdi_evt_t      tdi_ctrl_evt;
  dld_tdi_status_t   tdi_ctrl_status;
  dld_demap_evt_t    demap_ctrl_evt;
  dld_ldpc_evt_t     ldpc_ctrl_evt;
  dld_ldpc_status_t  ldpc_ctrl_status;
  dld_outer_evt_t    outer_ctrl_evt;
  dld_idle_t         all_ctrl_idle;

  // ==========================================================================
  // Sample path
  // ==========================================================================
  logic              fe_acq_valid;
  dld_fe_acq_t       fe_acq_data;
  dld_acq_fe_ctl_t   acq_fe_ctl;
  logic              acq_ring_valid;
  dld_acq_ring_t     acq_ring_data;
  logic              fring_acq_overrun;

  // Frame ring toward the frame sequencer
  logic              fring_fseq_frame_valid;
  logic              fseq_fring_frame_ready;
  dld_ring_frame_t   fring_fseq_frame;
  logic              fseq_fring_release;

  // Frame ring read ports
  logic              chest_fring_rd_valid;
  logic              fring_chest_rd_ready;
  dld_ring_addr_t    chest_fring_rd_addr;
  logic              fring_chest_rd_data_valid;
  dld_cplx12_t       fring_chest_rd_data;
  logic              hdrrm_fring_rd_valid;
  logic              fring_hdrrm_rd_ready;
  dld_ring_addr_t    hdrrm_fring_rd_addr;
  logic              fring_hdrrm_rd_data_valid;
  dld_cplx12_t       fring_hdrrm_rd_data;

  // ==========================================================================
  // Frame processing
  // ==========================================================================
  // Sequencer steps
  logic              fseq_chest_step_valid;
  dld_ch_step_e      fseq_chest_step;
  logic              chest_fseq_done;
  logic              fseq_hdrrm_step_valid;
  dld_hr_step_e      fseq_hdrrm_step;
  logic              hdrrm_fseq_done;
  logic              fseq_eq_step_valid;
  dld_eq_step_e      fseq_eq_step;
  logic              eq_fseq_done;
  dld_ring_frame_t   fseq_all_frame;

  // Taps, noise and the cleaned window
  logic              chest_hdrrm_tap_valid;
  logic              hdrrm_chest_tap_ready;
  dld_tap_t          chest_hdrrm_tap;
  dld_cplx12_t       chest_hdrrm_phase;
  logic [15:0]       chest_eq_noise_var;
  logic              hdrrm_chest_win_valid;
  logic              chest_hdrrm_win_ready;
  dld_cplx16_t       hdrrm_chest_win_data;

  // Engine load ports
  logic              chest_xf_load_valid;
  logic              xf_chest_load_ready;
  dld_xf_load_t      chest_xf_load_data;
  dld_exp_t          chest_xf_load_exp;
  logic              hdrrm_xf_load_valid;
  logic              xf_hdrrm_load_ready;
  dld_xf_load_t      hdrrm_xf_load_data;
  dld_exp_t          hdrrm_xf_load_exp;

  // Engine read ports, data after the engine's fixed read latency
  logic              hdrrm_xf_rd_en;
  dld_body_addr_t    hdrrm_xf_rd_addr;
  logic              eq_xf_rd_en;
  dld_body_addr_t    eq_xf_rd_addr;
  logic              fdi_xf_rd_en;
  dld_body_addr_t    fdi_xf_rd_addr;
  dld_cplx16_t       xf_all_rd_data;
  dld_exp_t          xf_all_result_exp;

  // Engine read-modify-write port
  logic              xf_eq_rmw_valid;
  logic              eq_xf_rmw_ready;
  dld_xf_rmw_t       xf_eq_rmw_data;
  logic              eq_xf_rmw_valid;
  logic              xf_eq_rmw_ready;
  dld_xf_rmw_t       eq_xf_rmw_data;

  // Equalizer and frequency deinterleaver
  logic              eq_fdi_pos_rd_en;
  dld_body_addr_t    eq_fdi_pos_rd_carrier;
  dld_body_addr_t    fdi_eq_pos;
  logic              fdi_eq_valid;
  dld_body_addr_t    fdi_eq_carrier;
  logic              fdi_eq_last;
  logic              eq_fdi_valid;
  logic              fdi_eq_ready;
  dld_sym_t          eq_fdi_sym;
  dld_data_mode_t    eq_fdi_mode;
  logic              eq_fdi_disc;

  // ==========================================================================
  // Symbol and codeword streams
  // ==========================================================================
  logic              fdi_tdi_valid;
  logic              tdi_fdi_ready;
  dld_eq_tdi_t       fdi_tdi_data;
  logic              tdi_demap_valid;
  logic              demap_tdi_ready;
  dld_tdi_demap_t    tdi_demap_data;
  logic              demap_ldpc_valid;
  logic              ldpc_demap_ready;
  dld_demap_ldpc_t   demap_ldpc_data;
  logic              ldpc_demap_cw_done;
  logic              ldpc_demap_cw_fail;
  logic              ldpc_outer_valid;
  logic              outer_ldpc_ready;
  dld_ldpc_outer_t   ldpc_outer_data;

  // ==========================================================================
  // Unit 1: front end
  // ==========================================================================
  dld_frontend u_frontend (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .adc_clk            (adc_clk),
    .adc_rst_n          (adc_rst_n),
    .adc_valid          (adc_valid),
    .adc_i              (adc_i),
    .adc_q              (adc_q),
    .cfg_rx             (ctrl_all_cfg.rx),
    .cfg_fe             (ctrl_all_cfg.fe),
    .tbl_req            (ctrl_all_tbl_req),
    .fe_ctrl_tbl_rdata  (fe_ctrl_tbl_rdata),
    .acq_fe_ctl         (acq_fe_ctl),
    .fe_acq_valid       (fe_acq_valid),
    .fe_acq_data        (fe_acq_data),
    .fe_acq_evt         (fe_acq_evt),
    .fe_acq_gain        (fe_acq_gain),
    .fe_ctrl_evt        (fe_ctrl_evt),
    .fe_ctrl_agc_gain   (fe_ctrl_agc_gain),
    .fe_ctrl_idle       (all_ctrl_idle.frontend)
  );

  // ==========================================================================
  // Unit 2: acquisition and tracking, frame ring
  // ==========================================================================
  dld_acq #(
    .SMALL (SMALL)
  ) u_acq (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .cfg_rx             (ctrl_all_cfg.rx),
    .cfg_acq            (ctrl_all_cfg.acq),
    .tbl_req            (ctrl_all_tbl_req),
    .acq_ctrl_tbl_rdata (acq_ctrl_tbl_rdata),
    .fe_acq_valid       (fe_acq_valid),
    .fe_acq_data        (fe_acq_data),
    .fe_acq_evt         (fe_acq_evt),
    .fe_acq_gain        (fe_acq_gain),
    .ctrl_acq_relock    (ctrl_acq_relock),
    .acq_fe_ctl         (acq_fe_ctl),
    .acq_ring_valid     (acq_ring_valid),
    .acq_ring_data      (acq_ring_data),
    .fring_acq_overrun  (fring_acq_overrun),
    .acq_ctrl_evt       (acq_ctrl_evt),
    .acq_ctrl_status    (acq_ctrl_status),
    .acq_ctrl_idle      (all_ctrl_idle.acq)
  );

  dld_fring u_fring (
    .clk                       (clk),
    .rst_n                     (core_rst_n),
    .cfg_rx                    (ctrl_all_cfg.rx),
    .acq_ring_valid            (acq_ring_valid),
    .acq_ring_data             (acq_ring_data),
    .fring_acq_overrun         (fring_acq_overrun),
    .fring_fseq_frame_valid    (fring_fseq_frame_valid),
    .fseq_fring_frame_ready    (fseq_fring_frame_ready),
    .fring_fseq_frame          (fring_fseq_frame),
    .fseq_fring_release        (fseq_fring_release),
    .chest_fring_rd_valid      (chest_fring_rd_valid),
    .fring_chest_rd_ready      (fring_chest_rd_ready),
    .chest_fring_rd_addr       (chest_fring_rd_addr),
    .fring_chest_rd_data_valid (fring_chest_rd_data_valid),
    .fring_chest_rd_data       (fring_chest_rd_data),
    .hdrrm_fring_rd_valid      (hdrrm_fring_rd_valid),
    .fring_hdrrm_rd_ready      (fring_hdrrm_rd_ready),
    .hdrrm_fring_rd_addr       (hdrrm_fring_rd_addr),
    .fring_hdrrm_rd_data_valid (fring_hdrrm_rd_data_valid),
    .fring_hdrrm_rd_data       (fring_hdrrm_rd_data)
  );

  // ==========================================================================
  // Unit 3: channel estimator
  // ==========================================================================
  dld_chest u_chest (
    .clk                       (clk),
    .rst_n                     (core_rst_n),
    .cfg_rx                    (ctrl_all_cfg.rx),
    .cfg_chest                 (ctrl_all_cfg.chest),
    .tbl_req                   (ctrl_all_tbl_req),
    .fseq_chest_step_valid     (fseq_chest_step_valid),
    .fseq_chest_step           (fseq_chest_step),
    .fseq_chest_frame          (fseq_all_frame),
    .chest_fseq_done           (chest_fseq_done),
    .chest_fring_rd_valid      (chest_fring_rd_valid),
    .fring_chest_rd_ready      (fring_chest_rd_ready),
    .chest_fring_rd_addr       (chest_fring_rd_addr),
    .fring_chest_rd_data_valid (fring_chest_rd_data_valid),
    .fring_chest_rd_data       (fring_chest_rd_data),
    .chest_hdrrm_tap_valid     (chest_hdrrm_tap_valid),
    .hdrrm_chest_tap_ready     (hdrrm_chest_tap_ready),
    .chest_hdrrm_tap           (chest_hdrrm_tap),
    .chest_hdrrm_phase         (chest_hdrrm_phase),
    .hdrrm_chest_win_valid     (hdrrm_chest_win_valid),
    .chest_hdrrm_win_ready     (chest_hdrrm_win_ready),
    .hdrrm_chest_win_data      (hdrrm_chest_win_data),
    .chest_xf_load_valid       (chest_xf_load_valid),
    .xf_chest_load_ready       (xf_chest_load_ready),
    .chest_xf_load_data        (chest_xf_load_data),
    .chest_xf_load_exp         (chest_xf_load_exp),
    .chest_eq_noise_var        (chest_eq_noise_var),
    .chest_ctrl_evt            (chest_ctrl_evt),
    .chest_ctrl_status         (chest_ctrl_status),
    .chest_ctrl_idle           (all_ctrl_idle.chest)
  );

  // ==========================================================================
  // Unit 4: header removal and cyclic reconstruction
  // ==========================================================================
  dld_hdrrm #(
    .SMALL (SMALL)
  ) u_hdrrm (
    .clk                       (clk),
    .rst_n                     (core_rst_n),
    .cfg_rx                    (ctrl_all_cfg.rx),
    .tbl_req                   (ctrl_all_tbl_req),
    .fseq_hdrrm_step_valid     (fseq_hdrrm_step_valid),
    .fseq_hdrrm_step           (fseq_hdrrm_step),
    .fseq_hdrrm_frame          (fseq_all_frame),
    .hdrrm_fseq_done           (hdrrm_fseq_done),
    .hdrrm_fring_rd_valid      (hdrrm_fring_rd_valid),
    .fring_hdrrm_rd_ready      (fring_hdrrm_rd_ready),
    .hdrrm_fring_rd_addr       (hdrrm_fring_rd_addr),
    .fring_hdrrm_rd_data_valid (fring_hdrrm_rd_data_valid),
    .fring_hdrrm_rd_data       (fring_hdrrm_rd_data),
    .chest_hdrrm_tap_valid     (chest_hdrrm_tap_valid),
    .hdrrm_chest_tap_ready     (hdrrm_chest_tap_ready),
    .chest_hdrrm_tap           (chest_hdrrm_tap),
    .chest_hdrrm_phase         (chest_hdrrm_phase),
    .hdrrm_chest_win_valid     (hdrrm_chest_win_valid),
    .chest_hdrrm_win_ready     (chest_hdrrm_win_ready),
    .hdrrm_chest_win_data      (hdrrm_chest_win_data),
    .hdrrm_xf_load_valid       (hdrrm_xf_load_valid),
    .xf_hdrrm_load_ready       (xf_hdrrm_load_ready),
    .hdrrm_xf_load_data        (hdrrm_xf_load_data),
    .hdrrm_xf_load_exp         (hdrrm_xf_load_exp),
    .hdrrm_xf_rd_en            (hdrrm_xf_rd_en),
    .hdrrm_xf_rd_addr          (hdrrm_xf_rd_addr),
    .xf_hdrrm_rd_data          (xf_all_rd_data),
    .xf_hdrrm_result_exp       (xf_all_result_exp),
    .hdrrm_ctrl_idle           (all_ctrl_idle.hdrrm)
  );

  // ==========================================================================
  // Unit 5: transform engine and frame sequencer
  // ==========================================================================
  dld_xform #(
    .SMALL (SMALL)
  ) u_xform (
    .clk                     (clk),
    .rst_n                   (core_rst_n),
    .cfg_rx                  (ctrl_all_cfg.rx),
    .fring_fseq_frame_valid  (fring_fseq_frame_valid),
    .fseq_fring_frame_ready  (fseq_fring_frame_ready),
    .fring_fseq_frame        (fring_fseq_frame),
    .fseq_fring_release      (fseq_fring_release),
    .fseq_all_frame          (fseq_all_frame),
    .fseq_chest_step_valid   (fseq_chest_step_valid),
    .fseq_chest_step         (fseq_chest_step),
    .chest_fseq_done         (chest_fseq_done),
    .fseq_hdrrm_step_valid   (fseq_hdrrm_step_valid),
    .fseq_hdrrm_step         (fseq_hdrrm_step),
    .hdrrm_fseq_done         (hdrrm_fseq_done),
    .fseq_eq_step_valid      (fseq_eq_step_valid),
    .fseq_eq_step            (fseq_eq_step),
    .eq_fseq_done            (eq_fseq_done),
    .chest_xf_load_valid     (chest_xf_load_valid),
    .xf_chest_load_ready     (xf_chest_load_ready),
    .chest_xf_load_data      (chest_xf_load_data),
    .chest_xf_load_exp       (chest_xf_load_exp),
    .hdrrm_xf_load_valid     (hdrrm_xf_load_valid),
    .xf_hdrrm_load_ready     (xf_hdrrm_load_ready),
    .hdrrm_xf_load_data      (hdrrm_xf_load_data),
    .hdrrm_xf_load_exp       (hdrrm_xf_load_exp),
    .hdrrm_xf_rd_en          (hdrrm_xf_rd_en),
    .hdrrm_xf_rd_addr        (hdrrm_xf_rd_addr),
    .eq_xf_rd_en             (eq_xf_rd_en),
    .eq_xf_rd_addr           (eq_xf_rd_addr),
    .fdi_xf_rd_en            (fdi_xf_rd_en),
    .fdi_xf_rd_addr          (fdi_xf_rd_addr),
    .xf_all_rd_data          (xf_all_rd_data),
    .xf_all_result_exp       (xf_all_result_exp),
    .xf_eq_rmw_valid         (xf_eq_rmw_valid),
    .eq_xf_rmw_ready         (eq_xf_rmw_ready),
    .xf_eq_rmw_data          (xf_eq_rmw_data),
    .eq_xf_rmw_valid         (eq_xf_rmw_valid),
    .xf_eq_rmw_ready         (xf_eq_rmw_ready),
    .eq_xf_rmw_data          (eq_xf_rmw_data),
    .xform_ctrl_idle         (all_ctrl_idle.xform)
  );

  // ==========================================================================
  // Units 6 and 7: equalizer and frequency deinterleaver
  // ==========================================================================
  dld_eq #(
    .SMALL (SMALL)
  ) u_eq (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .cfg_rx              (ctrl_all_cfg.rx),
    .cfg_eq              (ctrl_all_cfg.eq),
    .tbl_req             (ctrl_all_tbl_req),
    .eq_ctrl_tbl_rdata   (eq_ctrl_tbl_rdata),
    .fseq_eq_step_valid  (fseq_eq_step_valid),
    .fseq_eq_step        (fseq_eq_step),
    .fseq_eq_frame       (fseq_all_frame),
    .eq_fseq_done        (eq_fseq_done),
    .eq_xf_rd_en         (eq_xf_rd_en),
    .eq_xf_rd_addr       (eq_xf_rd_addr),
    .xf_eq_rd_data       (xf_all_rd_data),
    .xf_eq_result_exp    (xf_all_result_exp),
    .xf_eq_rmw_valid     (xf_eq_rmw_valid),
    .eq_xf_rmw_ready     (eq_xf_rmw_ready),
    .xf_eq_rmw_data      (xf_eq_rmw_data),
    .eq_xf_rmw_valid     (eq_xf_rmw_valid),
    .xf_eq_rmw_ready     (xf_eq_rmw_ready),
    .eq_xf_rmw_data      (eq_xf_rmw_data),
    .chest_eq_noise_var  (chest_eq_noise_var),
    .eq_fdi_pos_rd_en    (eq_fdi_pos_rd_en),
    .eq_fdi_pos_rd_carrier(eq_fdi_pos_rd_carrier),
    .fdi_eq_pos          (fdi_eq_pos),
    .fdi_eq_valid        (fdi_eq_valid),
    .fdi_eq_carrier      (fdi_eq_carrier),
    .fdi_eq_last         (fdi_eq_last),
    .eq_fdi_valid        (eq_fdi_valid),
    .fdi_eq_ready        (fdi_eq_ready),
    .eq_fdi_sym          (eq_fdi_sym),
    .eq_fdi_mode         (eq_fdi_mode),
    .eq_fdi_disc         (eq_fdi_disc),
    .eq_ctrl_evt         (eq_ctrl_evt),
    .eq_ctrl_status      (eq_ctrl_status),
    .eq_ctrl_idle        (all_ctrl_idle.eq)
  );

  dld_fdi #(
    .SMALL (SMALL)
  ) u_fdi (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .cfg_rx              (ctrl_all_cfg.rx),
    .tbl_req             (ctrl_all_tbl_req),
    .fdi_ctrl_tbl_rdata  (fdi_ctrl_tbl_rdata),
    .fseq_fdi_step_valid (fseq_eq_step_valid),
    .fseq_fdi_step       (fseq_eq_step),
    .fseq_fdi_frame      (fseq_all_frame),
    .fdi_xf_rd_en        (fdi_xf_rd_en),
    .fdi_xf_rd_addr      (fdi_xf_rd_addr),
    .eq_fdi_pos_rd_en    (eq_fdi_pos_rd_en),
    .eq_fdi_pos_rd_carrier(eq_fdi_pos_rd_carrier),
    .fdi_eq_pos          (fdi_eq_pos),
    .fdi_eq_valid        (fdi_eq_valid),
    .fdi_eq_carrier      (fdi_eq_carrier),
    .fdi_eq_last         (fdi_eq_last),
    .eq_fdi_valid        (eq_fdi_valid),
    .fdi_eq_ready        (fdi_eq_ready),
    .eq_fdi_sym          (eq_fdi_sym),
    .eq_fdi_mode         (eq_fdi_mode),
    .eq_fdi_disc         (eq_fdi_disc),
    .fdi_tdi_valid       (fdi_tdi_valid),
    .tdi_fdi_ready       (tdi_fdi_ready),
    .fdi_tdi_data        (fdi_tdi_data)
  );

  // ==========================================================================
  // Unit 8: time deinterleaver
  // ==========================================================================
  dld_tdi #(
    .SMALL    (SMALL),
    .AXI_ID_W (AXI_ID_W)
  ) u_tdi (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .cfg_rx           (ctrl_all_cfg.rx),
    .cfg_tdi          (ctrl_all_cfg.tdi),
    .fdi_tdi_valid    (fdi_tdi_valid),
    .tdi_fdi_ready    (tdi_fdi_ready),
    .fdi_tdi_data     (fdi_tdi_data),
    .tdi_demap_valid  (tdi_demap_valid),
    .demap_tdi_ready  (demap_tdi_ready),
    .tdi_demap_data   (tdi_demap_data),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awlock     (m_axi_awlock),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_awqos      (m_axi_awqos),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bid        (m_axi_bid),
    .m_axi_bresp      (m_axi_bresp),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arlock     (m_axi_arlock),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_arqos      (m_axi_arqos),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rdata      (m_axi_rdata),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .tdi_ctrl_evt     (tdi_ctrl_evt),
    .tdi_ctrl_status  (tdi_ctrl_status),
    .tdi_ctrl_idle    (all_ctrl_idle.tdi)
  );

  // ==========================================================================
  // Unit 9: soft demapper
  // ==========================================================================
  dld_demap #(
    .SMALL (SMALL)
  ) u_demap (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg_rx               (ctrl_all_cfg.rx),
    .cfg_demap            (ctrl_all_cfg.demap),
    .tbl_req              (ctrl_all_tbl_req),
    .demap_ctrl_tbl_rdata (demap_ctrl_tbl_rdata),
    .tdi_demap_valid      (tdi_demap_valid),
    .demap_tdi_ready      (demap_tdi_ready),
    .tdi_demap_data       (tdi_demap_data),
    .demap_ldpc_valid     (demap_ldpc_valid),
    .ldpc_demap_ready     (ldpc_demap_ready),
    .demap_ldpc_data      (demap_ldpc_data),
    .ldpc_demap_cw_done   (ldpc_demap_cw_done),
    .ldpc_demap_cw_fail   (ldpc_demap_cw_fail),
    .demap_ctrl_evt       (demap_ctrl_evt),
    .demap_ctrl_idle      (all_ctrl_idle.demap)
  );

  // ==========================================================================
  // Unit 10: LDPC decoder
  // ==========================================================================
  dld_ldpc #(
    .LANES (LDPC_LANES)
  ) u_ldpc (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .cfg_rx              (ctrl_all_cfg.rx),
    .cfg_ldpc            (ctrl_all_cfg.ldpc),
    .tbl_req             (ctrl_all_tbl_req),
    .ldpc_ctrl_tbl_rdata (ldpc_ctrl_tbl_rdata),
    .demap_ldpc_valid    (demap_ldpc_valid),
    .ldpc_demap_ready    (ldpc_demap_ready),
    .demap_ldpc_data     (demap_ldpc_data),
    .ldpc_demap_cw_done  (ldpc_demap_cw_done),
    .ldpc_demap_cw_fail  (ldpc_demap_cw_fail),
    .ldpc_outer_valid    (ldpc_outer_valid),
    .outer_ldpc_ready    (outer_ldpc_ready),
    .ldpc_outer_data     (ldpc_outer_data),
    .ldpc_ctrl_evt       (ldpc_ctrl_evt),
    .ldpc_ctrl_status    (ldpc_ctrl_status),
    .ldpc_ctrl_idle      (all_ctrl_idle.ldpc)
  );

  // ==========================================================================
  // Unit 11: outer decoder and TS port
  // ==========================================================================
  dld_outer u_outer (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg_rx               (ctrl_all_cfg.rx),
    .cfg_outer            (ctrl_all_cfg.outer),
    .tbl_req              (ctrl_all_tbl_req),
    .outer_ctrl_tbl_rdata (outer_ctrl_tbl_rdata),
    .ldpc_outer_valid     (ldpc_outer_valid),
    .outer_ldpc_ready     (outer_ldpc_ready),
    .ldpc_outer_data      (ldpc_outer_data),
    .ts_data              (ts_data),
    .ts_valid             (ts_valid),
    .ts_start             (ts_start),
    .ts_error             (ts_error),
    .ts_ready             (ts_ready),
    .outer_ctrl_evt       (outer_ctrl_evt),
    .outer_ctrl_idle      (all_ctrl_idle.outer)
  );

  // ==========================================================================
  // Unit 12: control
  // ==========================================================================
  dld_ctrl #(
    .SMALL (SMALL)
  ) u_ctrl (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .pprot                (pprot),
    .pready               (pready),
    .prdata               (prdata),
    .pslverr              (pslverr),
    .ctrl_all_cfg         (ctrl_all_cfg),
    .ctrl_all_tbl_req     (ctrl_all_tbl_req),
    .fe_ctrl_tbl_rdata    (fe_ctrl_tbl_rdata),
    .acq_ctrl_tbl_rdata   (acq_ctrl_tbl_rdata),
    .eq_ctrl_tbl_rdata    (eq_ctrl_tbl_rdata),
    .fdi_ctrl_tbl_rdata   (fdi_ctrl_tbl_rdata),
    .demap_ctrl_tbl_rdata (demap_ctrl_tbl_rdata),
    .ldpc_ctrl_tbl_rdata  (ldpc_ctrl_tbl_rdata),
    .outer_ctrl_tbl_rdata (outer_ctrl_tbl_rdata),
    .fe_ctrl_evt          (fe_ctrl_evt),
    .fe_ctrl_agc_gain     (fe_ctrl_agc_gain),
    .acq_ctrl_evt         (acq_ctrl_evt),
    .acq_ctrl_status      (acq_ctrl_status),
    .chest_ctrl_evt       (chest_ctrl_evt),
    .chest_ctrl_status    (chest_ctrl_status),
    .eq_ctrl_evt          (eq_ctrl_evt),
    .eq_ctrl_status       (eq_ctrl_status),
    .tdi_ctrl_evt         (tdi_ctrl_evt),
    .tdi_ctrl_status      (tdi_ctrl_status),
    .demap_ctrl_evt       (demap_ctrl_evt),
    .ldpc_ctrl_evt        (ldpc_ctrl_evt),
    .ldpc_ctrl_status     (ldpc_ctrl_status),
    .outer_ctrl_evt       (outer_ctrl_evt),
    .all_ctrl_idle        (all_ctrl_idle),
    .irq                  (irq),
    .lock                 (lock),
    .ctrl_acq_relock      (ctrl_acq_relock)
  );

endmodule
