// ============================================================================
// dld_acq_tb.sv : acquisition with a symbol player and records
// ============================================================================

module dld_acq_tb
  import dld_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  dld_cfg_rx_t                   cfg_rx,
    input  dld_cfg_acq_t                  cfg_acq,
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] acq_ctrl_tbl_rdata,
    input  dld_fe_evt_t                   fe_acq_evt,
    input  logic                   [11:0] fe_acq_gain,
    input  logic                          ctrl_acq_relock,
    output dld_acq_fe_ctl_t               acq_fe_ctl,
    output logic                          acq_ring_valid,
    output dld_acq_ring_t                 acq_ring_data,
    input  logic                          fring_acq_overrun,
    output dld_acq_evt_t                  acq_ctrl_evt,
    output dld_acq_status_t               acq_ctrl_status,
    output logic                          acq_ctrl_idle,
    input  logic                          player_open,
    input  logic                          player_strobe,
    input  dld_cplx12_t                   player_sample,
    output logic                          monitor_hit
);

  localparam int unsigned SAMPLE_CYCLES = 35;

  // ==========================================================================
  // Symbol player
  // ==========================================================================
  // The test writes the on-time sample of a symbol and toggles the strobe.
  // It is sent at the next falling edge, the off-time zero sample follows
  // 35 cycles later, and each sample is valid for one cycle.
  logic        fe_acq_valid;
  dld_fe_acq_t fe_acq_data;
  logic        strobe_seen;
  logic        second_due;
  int unsigned second_wait;

  always @(negedge clk) begin
    fe_acq_valid <= 1'b0;
    if (player_strobe != strobe_seen) begin
      strobe_seen         <= player_strobe;
      fe_acq_valid        <= 1'b1;
      fe_acq_data.sample  <= player_sample;
      fe_acq_data.on_time <= 1'b1;
      second_due          <= 1'b1;
      second_wait         <= SAMPLE_CYCLES - 1;
    end else if (second_due) begin
      if (second_wait == 0) begin
        fe_acq_valid <= 1'b1;
        fe_acq_data  <= '0;
        second_due   <= 1'b0;
      end else begin
        second_wait <= second_wait - 1;
      end
    end
  end

  initial begin
    strobe_seen  = 1'b0;
    second_due   = 1'b0;
    second_wait  = 0;
    fe_acq_valid = 1'b0;
    fe_acq_data  = '0;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  dld_acq u_acq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rx            (cfg_rx),
      .cfg_acq           (cfg_acq),
      .tbl_req           (tbl_req),
      .acq_ctrl_tbl_rdata(acq_ctrl_tbl_rdata),
      .fe_acq_valid      (fe_acq_valid),
      .fe_acq_data       (fe_acq_data),
      .fe_acq_evt        (fe_acq_evt),
      .fe_acq_gain       (fe_acq_gain),
      .ctrl_acq_relock   (ctrl_acq_relock),
      .acq_fe_ctl        (acq_fe_ctl),
      .acq_ring_valid    (acq_ring_valid),
      .acq_ring_data     (acq_ring_data),
      .fring_acq_overrun (fring_acq_overrun),
      .acq_ctrl_evt      (acq_ctrl_evt),
      .acq_ctrl_status   (acq_ctrl_status),
      .acq_ctrl_idle     (acq_ctrl_idle)
  );

  // ==========================================================================
  // Monitor events
  // ==========================================================================
  // The test's monitor reads the carrier pulses, the events and the AGC hold
  // at the falling edge of every cycle that raises monitor_hit, and sleeps
  // otherwise.
  logic freeze_seen;

  always @(posedge clk) begin
    freeze_seen <= acq_fe_ctl.agc_freeze;
  end

  always_comb begin
    monitor_hit = u_acq.u_carrier.cordic_start || u_acq.u_carrier.cordic_done
        || u_acq.u_carrier.alias_ready || u_acq.u_carrier.window_done || (acq_ctrl_evt != '0)
        || (acq_fe_ctl.agc_freeze != freeze_seen);
  end

  // ==========================================================================
  // Ring and correlator records
  // ==========================================================================
  // Each record is read at the falling edge after its valid rises, one line
  // per word, and a reference load writes a line of its own ahead of a result
  // of the same edge. The files open in the working folder at the rise of
  // player_open, which the test raises from its build folder.
  int   ring_fd = 0;
  int   corr_fd = 0;
  logic ring_seen;
  logic corr_seen;
  logic load_seen;

  always @(posedge player_open) begin
    if (ring_fd != 0) $fclose(ring_fd);
    if (corr_fd != 0) $fclose(corr_fd);
    ring_fd = $fopen("acq_ring.txt", "w");
    corr_fd = $fopen("acq_corr.txt", "w");
    if (ring_fd == 0 || corr_fd == 0) $fatal(1, "record files not opened");
  end

  always @(negedge clk) begin
    ring_seen <= acq_ring_valid;
    corr_seen <= u_acq.u_corr.corr_valid;
    load_seen <= u_acq.ref_load;
    if (u_acq.ref_load && !load_seen && corr_fd != 0) begin
      $fwrite(corr_fd, "L\n");
      $fflush(corr_fd);
    end
    if (u_acq.u_corr.corr_valid && !corr_seen && corr_fd != 0) begin
      $fwrite(corr_fd, "%h %h %h %h %h\n", u_acq.u_corr.corr_re, u_acq.u_corr.corr_im,
              u_acq.u_corr.corr_mag, u_acq.u_corr.corr_thresh, u_acq.u_corr.corr_above);
      $fflush(corr_fd);
    end
    if (acq_ring_valid && !ring_seen && ring_fd != 0) begin
      $fwrite(ring_fd, "%h\n", acq_ring_data);
      $fflush(ring_fd);
    end
  end

  initial begin
    freeze_seen = 1'b0;
    ring_seen   = 1'b0;
    corr_seen   = 1'b0;
    load_seen   = 1'b0;
  end

endmodule
