// ============================================================================
// dld_rx_tb.sv : front end and acquisition with a sample player
// ============================================================================

module dld_rx_tb
  import dld_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            adc_clk,
    input  logic            adc_rst_n,
    input  dld_cfg_rx_t     cfg_rx,
    input  dld_cfg_fe_t     cfg_fe,
    input  dld_cfg_acq_t    cfg_acq,
    input  dld_tbl_req_t    tbl_req,
    input  logic            player_load,
    input  logic            player_run,
    input  int unsigned     player_count,
    output int unsigned     player_sent,
    output logic            acq_ring_valid,
    output dld_acq_ring_t   acq_ring_data,
    output dld_fe_evt_t     fe_ctrl_evt,
    output dld_acq_evt_t    acq_ctrl_evt,
    output dld_acq_status_t acq_ctrl_status,
    output dld_acq_fe_ctl_t acq_fe_ctl,
    output logic            monitor_hit,
    output int unsigned     ring_count
);

  // ==========================================================================
  // Sample player, one word per tuner clock from a file the test writes
  // ==========================================================================
  // The file is read as it is played, because a loop that loads it into an
  // array steps the compiled image down to the simulator's slower form.
  int          sample_fd = 0;
  int          sample_got;
  logic [23:0] sample_word;
  logic        adc_valid;
  logic [11:0] adc_i;
  logic [11:0] adc_q;

  always @(posedge player_load) begin
    if (sample_fd != 0) $fclose(sample_fd);
    sample_fd = $fopen("rx_samples.hex", "r");
    if (sample_fd == 0) $fatal(1, "rx_samples.hex not found");
  end

  always @(posedge adc_clk) begin
    if (player_run && (player_sent < player_count)) begin
      sample_got = $fscanf(sample_fd, "%h\n", sample_word);
      if (sample_got != 1) $fatal(1, "rx_samples.hex ends after %0d words", player_sent);
      adc_valid   <= 1'b1;
      adc_i       <= sample_word[23:12];
      adc_q       <= sample_word[11:0];
      player_sent <= player_sent + 1;
    end else begin
      adc_valid <= 1'b0;
      if (!player_run) begin
        player_sent <= 0;
      end
    end
  end

  // ==========================================================================
  // Units as connected at the top level
  // ==========================================================================
  logic               fe_acq_valid;
  dld_fe_acq_t        fe_acq_data;
  dld_fe_evt_t        fe_acq_evt;
  logic        [11:0] fe_acq_gain;
  logic        [31:0] fe_tbl_rdata;
  logic        [31:0] acq_tbl_rdata;
  logic        [11:0] agc_gain;
  logic               fe_idle;
  logic               acq_idle;

  dld_frontend u_frontend (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_clk          (adc_clk),
      .adc_rst_n        (adc_rst_n),
      .adc_valid        (adc_valid),
      .adc_i            (adc_i),
      .adc_q            (adc_q),
      .cfg_rx           (cfg_rx),
      .cfg_fe           (cfg_fe),
      .tbl_req          (tbl_req),
      .fe_ctrl_tbl_rdata(fe_tbl_rdata),
      .acq_fe_ctl       (acq_fe_ctl),
      .fe_acq_valid     (fe_acq_valid),
      .fe_acq_data      (fe_acq_data),
      .fe_acq_evt       (fe_acq_evt),
      .fe_acq_gain      (fe_acq_gain),
      .fe_ctrl_evt      (fe_ctrl_evt),
      .fe_ctrl_agc_gain (agc_gain),
      .fe_ctrl_idle     (fe_idle)
  );

  dld_acq u_acq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rx            (cfg_rx),
      .cfg_acq           (cfg_acq),
      .tbl_req           (tbl_req),
      .acq_ctrl_tbl_rdata(acq_tbl_rdata),
      .fe_acq_valid      (fe_acq_valid),
      .fe_acq_data       (fe_acq_data),
      .fe_acq_evt        (fe_acq_evt),
      .fe_acq_gain       (fe_acq_gain),
      .ctrl_acq_relock   (1'b0),
      .acq_fe_ctl        (acq_fe_ctl),
      .acq_ring_valid    (acq_ring_valid),
      .acq_ring_data     (acq_ring_data),
      .fring_acq_overrun (1'b0),
      .acq_ctrl_evt      (acq_ctrl_evt),
      .acq_ctrl_status   (acq_ctrl_status),
      .acq_ctrl_idle     (acq_idle)
  );

  // ==========================================================================
  // Monitor events
  // ==========================================================================
  // The test's monitor reads the ports at the falling edge of every cycle
  // that raises monitor_hit, and sleeps otherwise. Ring writes are counted
  // here, so that only header writes wake it.
  always_comb begin
    monitor_hit = acq_ctrl_evt.sync_found || acq_ctrl_evt.sync_lost || acq_ctrl_evt.frame_start
        || fe_ctrl_evt.fifo_overflow || u_acq.window_tick
        || (acq_ring_valid && acq_ring_data.tag.hdr_start);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= 0;
    end else if (acq_ring_valid) begin
      ring_count <= ring_count + 1;
    end
  end

endmodule
