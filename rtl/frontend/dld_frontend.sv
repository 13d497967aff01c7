// ============================================================================
// dld_frontend.sv : front end from tuner samples to matched filter
// ============================================================================

module dld_frontend
  import dld_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             adc_clk,
    input logic             adc_rst_n,
    input logic             adc_valid,
    input logic [ADC_W-1:0] adc_i,
    input logic [ADC_W-1:0] adc_q,

    input  dld_cfg_rx_t                   cfg_rx,
    input  dld_cfg_fe_t                   cfg_fe,
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] fe_ctrl_tbl_rdata,

    input  dld_acq_fe_ctl_t        acq_fe_ctl,
    output logic                   fe_acq_valid,
    output dld_fe_acq_t            fe_acq_data,
    output dld_fe_evt_t            fe_acq_evt,
    output logic            [11:0] fe_acq_gain,

    output dld_fe_evt_t        fe_ctrl_evt,
    output logic        [11:0] fe_ctrl_agc_gain,
    output logic               fe_ctrl_idle
);

  localparam int unsigned COEFS = 65;

  logic unused_cfg_rx;

  assign unused_cfg_rx = ^{cfg_rx.auto_mode, cfg_rx.hdr_auto, cfg_rx.hdr_forced, cfg_rx.two_iter,
                           cfg_rx.mode};

  // ==========================================================================
  // Clock crossing
  // ==========================================================================
  logic        dsp_rst_n;
  logic        enable;
  dld_cplx12_t adc_sample;
  logic        cdc_valid;
  logic        cdc_ready;
  dld_cplx12_t cdc_sample;
  logic        agc_in_ready;

  assign adc_sample.re = adc_i;
  assign adc_sample.im = adc_q;
  assign enable        = cfg_rx.rx_enable;

  // Samples are drained and dropped while the receiver is stopped
  assign cdc_ready     = enable ? agc_in_ready : 1'b1;

  dld_fe_cdc u_cdc (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_clk       (adc_clk),
      .adc_rst_n     (adc_rst_n),
      .adc_valid     (adc_valid),
      .adc_sample    (adc_sample),
      .rd_rst_n      (dsp_rst_n),
      .out_valid     (cdc_valid),
      .out_ready     (cdc_ready),
      .out_sample    (cdc_sample),
      .evt_overflow  (fe_ctrl_evt.fifo_overflow),
      .evt_sample_gap(fe_ctrl_evt.sample_gap)
  );

  // ==========================================================================
  // Gain control
  // ==========================================================================
  logic        agc_valid;
  logic        halfband_in_ready;
  dld_cplx12_t agc_sample;
  logic        agc_busy;

  dld_fe_agc u_agc (
      .clk       (clk),
      .rst_n     (dsp_rst_n),
      .enable    (enable),
      .freeze    (acq_fe_ctl.agc_freeze),
      .target    (cfg_fe.agc_target),
      .loop_shift(cfg_fe.agc_shift),
      .in_valid  (cdc_valid && enable),
      .in_ready  (agc_in_ready),
      .in_sample (cdc_sample),
      .out_valid (agc_valid),
      .out_ready (halfband_in_ready),
      .out_sample(agc_sample),
      .gain      (fe_ctrl_agc_gain),
      .busy      (agc_busy)
  );

  // ==========================================================================
  // Half-band prefilter
  // ==========================================================================
  // The resampler halves the rate with no filter of its own, so noise beyond
  // one symbol rate would fold into the signal band and cost 3 dB of SNR.
  logic        halfband_valid;
  logic        farrow_in_ready;
  dld_cplx12_t halfband_sample;
  logic        halfband_busy;

  dld_fe_halfband u_halfband (
      .clk       (clk),
      .rst_n     (dsp_rst_n),
      .enable    (enable),
      .in_valid  (agc_valid),
      .in_ready  (halfband_in_ready),
      .in_sample (agc_sample),
      .out_valid (halfband_valid),
      .out_ready (farrow_in_ready),
      .out_sample(halfband_sample),
      .busy      (halfband_busy)
  );

  // ==========================================================================
  // Resampler and derotator
  // ==========================================================================
  logic        farrow_valid;
  logic        nco_in_ready;
  dld_cplx12_t farrow_sample;
  logic        farrow_on_time;
  logic        farrow_busy;
  logic        nco_valid;
  logic        rrc_in_ready;
  dld_cplx12_t nco_sample;
  logic        nco_on_time;
  logic        nco_busy;

  dld_fe_farrow u_farrow (
      .clk        (clk),
      .rst_n      (dsp_rst_n),
      .enable     (enable),
      .timing_step(acq_fe_ctl.timing_step),
      .in_valid   (halfband_valid),
      .in_ready   (farrow_in_ready),
      .in_sample  (halfband_sample),
      .out_valid  (farrow_valid),
      .out_ready  (nco_in_ready),
      .out_sample (farrow_sample),
      .out_on_time(farrow_on_time),
      .busy       (farrow_busy)
  );

  dld_fe_nco u_nco (
      .clk            (clk),
      .rst_n          (dsp_rst_n),
      .enable         (enable),
      .nco_freq       (acq_fe_ctl.nco_freq),
      .nco_phase      (acq_fe_ctl.nco_phase),
      .nco_phase_valid(acq_fe_ctl.nco_phase_valid),
      .in_valid       (farrow_valid),
      .in_ready       (nco_in_ready),
      .in_sample      (farrow_sample),
      .in_on_time     (farrow_on_time),
      .out_valid      (nco_valid),
      .out_ready      (rrc_in_ready),
      .out_sample     (nco_sample),
      .out_on_time    (nco_on_time),
      .busy           (nco_busy)
  );

  // ==========================================================================
  // Matched filter
  // ==========================================================================
  logic signed [15:0] coef     [COEFS];
  logic               rrc_busy;

  dld_fe_rrc_coef #(
      .COEFS(COEFS)
  ) u_rrc_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl_req  (tbl_req),
      .tbl_rdata(fe_ctrl_tbl_rdata),
      .coef     (coef)
  );

  dld_fe_rrc #(
      .COEFS(COEFS)
  ) u_rrc (
      .clk        (clk),
      .rst_n      (dsp_rst_n),
      .enable     (enable),
      .taps       (cfg_fe.rrc_taps),
      .coef       (coef),
      .in_valid   (nco_valid),
      .in_ready   (rrc_in_ready),
      .in_sample  (nco_sample),
      .in_on_time (nco_on_time),
      .out_valid  (fe_acq_valid),
      .out_sample (fe_acq_data.sample),
      .out_on_time(fe_acq_data.on_time),
      .busy       (rrc_busy)
  );

  // Acquisition sees the same loss events and gain as control
  assign fe_acq_evt  = fe_ctrl_evt;
  assign fe_acq_gain = fe_ctrl_agc_gain;

  assign fe_ctrl_idle = !enable && !(agc_busy || halfband_busy || farrow_busy || nco_busy || rrc_busy);

endmodule
