// ============================================================================
// dld_chest.sv : channel estimator unit top
// ============================================================================

module dld_chest
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  dld_cfg_rx_t              cfg_rx,
    input  dld_cfg_chest_t           cfg_chest,
    input  dld_tbl_req_t             tbl_req,
    input  logic                     fseq_chest_step_valid,
    input  dld_ch_step_e             fseq_chest_step,
    input  dld_ring_frame_t          fseq_chest_frame,
    output logic                     chest_fseq_done,
    output logic                     chest_fring_rd_valid,
    input  logic                     fring_chest_rd_ready,
    output dld_ring_addr_t           chest_fring_rd_addr,
    input  logic                     fring_chest_rd_data_valid,
    input  dld_cplx12_t              fring_chest_rd_data,
    output logic                     chest_hdrrm_tap_valid,
    input  logic                     hdrrm_chest_tap_ready,
    output dld_tap_t                 chest_hdrrm_tap,
    output dld_cplx12_t              chest_hdrrm_phase,
    input  logic                     hdrrm_chest_win_valid,
    output logic                     chest_hdrrm_win_ready,
    input  dld_cplx16_t              hdrrm_chest_win_data,
    output logic                     chest_xf_load_valid,
    input  logic                     xf_chest_load_ready,
    output dld_xf_load_t             chest_xf_load_data,
    output dld_exp_t                 chest_xf_load_exp,
    output logic              [15:0] chest_eq_noise_var,
    output dld_chest_evt_t           chest_ctrl_evt,
    output dld_chest_status_t        chest_ctrl_status,
    output logic                     chest_ctrl_idle
);

  typedef enum logic [3:0] {
    CH_IDLE,
    CH_WIN_FILL,
    CH_RING_FILL,
    CH_CORR,
    CH_CORR_WAIT,
    CH_NOISE,
    CH_NOISE_WAIT,
    CH_NOISE_SCALE,
    CH_CANCEL,
    CH_TRACK,
    CH_SNR,
    CH_CFR,
    CH_FLUSH
  } chest_state_e;

  localparam int unsigned OUTSTANDING_W = FEED_OUTSTANDING_W;
  localparam dld_exp_t CIR_EXP = dld_exp_t'(-3);
  localparam int unsigned ACORR_ROW_W = LAG_W - HISTORY_SLOT_W;

  chest_state_e                        state;
  dld_ring_frame_t                     frame;
  lag_t                                length;
  logic                                acorr_ready;
  dld_hdr_mode_e                       acorr_mode;
  logic                                acorr_hit;
  logic                                acorr_build;
  logic                                ring_fill;
  logic                                flush;
  logic                                step_accept;
  logic                                provisional;

  // Ring copy, correlation feed and noise reads
  logic                                feed_take;
  logic            [         STEP_W:0] feed_offset;
  logic            [   NOISE_PAIR_W:0] noise_total;
  logic            [         STEP_W:0] noise_offset;
  logic            [OUTSTANDING_W-1:0] outstanding;

  // Correlator
  logic                                corr_start;
  logic                                corr_sample_valid;
  dld_cplx12_t                         corr_sample;
  lag_t                                corr_hdr_idx;
  logic                                corr_hdr_bit;
  logic                                corr_res_valid;
  lag_t                                corr_res_lag;
  corr_t                               corr_res_data;
  logic                                corr_busy;
  logic                                feed_bit;
  logic                                hdr_written;
  logic            [        SUM_W-1:0] mag_sum;
  logic            [              1:0] hdr_sample;
  logic            [              1:0] corr_hdr_sample;
  logic signed     [      ACORR_W-1:0] corr_res_acorr;
  logic                                cleaned;
  logic                                win_valid;
  logic                                win_in_range;
  logic                                win_noise_valid;
  logic                                win_noise_read;
  logic                                win_full;
  logic            [         STEP_W:0] win_last;
  logic                                win_rd_en;
  dld_cplx12_t                         win_rdata;
  logic                                mag_valid;
  logic            [         CORR_W:0] mag_value;

  // Noise from the cyclic extensions
  logic            [   NOISE_PAIR_W:0] noise_returned;
  logic                                noise_pipe_busy;
  logic            [             15:0] noise_var;
  logic                                tap_fire;
  noise_win_t                          noise_win;
  logic                                noise_list_rd_en;
  logic            [   CAND_IDX_W-1:0] noise_list_rd_addr;
  tap_entry_t                          noise_list_rd_data;
  lag_t                                noise_hdr_idx;
  logic                                noise_allow;
  logic                                corr_done;
  logic                                snr_finish;

  // RAM ports
  logic                                corr_ram_en;
  logic                                corr_ram_we;
  lag_t                                corr_ram_addr;
  lag_t                                corr_wr_addr;
  corr_t                               corr_wr_data;
  corr_t                               corr_ram_rdata;
  logic                                acorr_ram_we;
  logic                                acorr_row_we;
  logic                                acorr_row_re;
  logic            [ ACORR_ROW_W-1:0] acorr_row_wr_addr;
  logic            [ ACORR_ROW_W-1:0] acorr_row_rd_addr;
  acorr_row_t                          acorr_row_wdata;
  acorr_row_t                          acorr_row_wmask;
  acorr_row_t                          acorr_row_rdata;
  logic            [HISTORY_SLOT_W-1:0] acorr_rd_slot;
  logic signed     [      ACORR_W-1:0] acorr_ram_rdata;
  logic                                history_rd_en;
  logic                                history_wr_en;
  logic                                history_fresh;
  lag_t                                history_lag;

  // Cancellation and tracking
  logic                                cancel_start;
  logic                                cancel_corr_rd_en;
  lag_t                                cancel_corr_rd_addr;
  logic                                cancel_corr_wr_en;
  lag_t                                cancel_corr_wr_addr;
  corr_t                               cancel_corr_wr_data;
  logic                                cancel_acorr_rd_en;
  lag_t                                cancel_acorr_rd_addr;
  logic                                cand_ext_rd_en;
  logic            [   CAND_IDX_W-1:0] cand_ext_rd_addr;
  lag_t                                cand_rd_lag;
  logic            [   CAND_CNT_W-1:0] cand_count;
  logic                                norm_load;
  coef_t                               norm_coef;
  logic            [   CAND_CNT_W-1:0] pick_count;
  logic            [     CAND_MAX-1:0] cand_picked;
  logic                                cancel_overflow;
  logic                                cancel_done;
  logic                                cancel_busy;
  logic                                track_start;
  logic                                cfr_start;
  logic                                track_done;
  logic                                track_busy;
  logic                                snr_done;
  logic            [             15:0] snr_db_q8;
  logic            [             15:0] noise_start_value;
  logic                                noise_none;
  logic                                noise_none_q;
  logic                                noise_start_load;
  logic            [   CAND_CNT_W-1:0] tap_count;

  // |re| + |im| on one adder: a negative part enters as its ones' complement,
  // and its sign bit adds the missing one, so no negation chain comes first
  function automatic logic [CORR_W:0] mag_corr(input corr_t value);
    logic [CORR_W-1:0] re_ones;
    logic [CORR_W-1:0] im_ones;
    re_ones = value.re ^ {CORR_W{value.re[CORR_W-1]}};
    im_ones = value.im ^ {CORR_W{value.im[CORR_W-1]}};
    return (CORR_W + 1)'(re_ones) + (CORR_W + 1)'(im_ones) +
           (CORR_W + 1)'(value.re[CORR_W-1]) + (CORR_W + 1)'(value.im[CORR_W-1]);
  endfunction

  assign flush       = !cfg_rx.rx_enable && (state != CH_IDLE) && (state != CH_FLUSH);
  assign step_accept = fseq_chest_step_valid && cfg_rx.rx_enable && (state == CH_IDLE);
  assign length      = hdr_len(frame.hdr_mode);

  // ==========================================================================
  // Step sequencing
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= CH_IDLE;
      frame           <= '0;
      acorr_ready     <= 1'b0;
      acorr_mode      <= HDR_PN420;
      acorr_build     <= 1'b0;
      cleaned         <= 1'b0;
      provisional     <= 1'b0;
      chest_fseq_done <= 1'b0;
    end else begin
      chest_fseq_done <= 1'b0;
      if (hdr_written) begin
        acorr_ready <= 1'b0;
      end
      if (flush) begin
        state <= CH_FLUSH;
      end else begin
        case (state)
          CH_IDLE: begin
            if (step_accept) begin
              frame       <= fseq_chest_frame;
              acorr_build <= !acorr_hit;
              cleaned     <= (fseq_chest_step == CH_STEP_WIN_CORR);
              provisional <= (fseq_chest_step == CH_STEP_CORR) && fseq_chest_frame.two_iter;
              case (fseq_chest_step)
                CH_STEP_CORR:     state <= CH_RING_FILL;
                CH_STEP_CFR_LOAD: state <= CH_CFR;
                CH_STEP_WIN_CORR: state <= CH_WIN_FILL;
                default:          state <= CH_IDLE;
              endcase
            end
          end

          // Cleaned window from hdrrm, 2 L - 1 samples, taken also while idle
          CH_WIN_FILL: begin
            if (win_full) begin
              state <= CH_CORR;
            end
          end

          // The same span copied from the ring, so the correlation never
          // waits on the ring port
          CH_RING_FILL: begin
            if (win_full) begin
              state <= CH_CORR;
            end
          end

          CH_CORR: begin
            state <= CH_CORR_WAIT;
          end

          // The header autocorrelation table is built in the same pass
          CH_CORR_WAIT: begin
            if (corr_done) begin
              state <= CH_CANCEL;
              if (acorr_build) begin
                acorr_ready <= 1'b1;
                acorr_mode  <= frame.hdr_mode;
              end
            end
          end

          CH_CANCEL: begin
            if (cancel_done) begin
              state <= CH_TRACK;
            end
          end

          // Noise after the taps, whose lags place the noise window
          CH_TRACK: begin
            if (track_done) begin
              state <= CH_NOISE;
            end
          end

          CH_NOISE: begin
            state <= CH_NOISE_WAIT;
          end

          // With no window clear of the taps the noise variance is kept
          CH_NOISE_WAIT: begin
            if ((noise_returned == noise_total) && !noise_pipe_busy) begin
              state <= noise_win.valid ? CH_NOISE_SCALE : CH_SNR;
            end
          end

          CH_NOISE_SCALE: begin
            state <= CH_SNR;
          end

          CH_SNR: begin
            if (snr_done) begin
              state           <= CH_IDLE;
              chest_fseq_done <= 1'b1;
            end
          end

          CH_CFR: begin
            if (track_done) begin
              state           <= CH_IDLE;
              chest_fseq_done <= 1'b1;
            end
          end

          // Enable cleared: wait for ring reads already issued
          CH_FLUSH: begin
            if ((outstanding == '0) && !chest_fring_rd_valid && !track_busy) begin
              state <= CH_IDLE;
            end
          end

          default: state <= CH_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Ring copy, correlation feed and noise reads
  // ==========================================================================
  dld_chest_feed u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .hdr_mode     (frame.hdr_mode),
      .hdr_base     (frame.hdr_base),
      .length       (length),
      .fill_start   (step_accept && (fseq_chest_step == CH_STEP_CORR)),
      .fill_wait    (ring_fill),
      .feed_start   (state == CH_CORR),
      .corr_wait    (state == CH_CORR_WAIT),
      .noise_start  (state == CH_NOISE),
      .noise_wait   (state == CH_NOISE_WAIT),
      .noise_first  (noise_win.first),
      .noise_pairs  (noise_win.pairs),
      .noise_residual(noise_win.residual),
      .noise_allow  (noise_allow),
      .feed_take    (feed_take),
      .feed_offset  (feed_offset),
      .noise_offset (noise_offset),
      .noise_total  (noise_total),
      .noise_read   (win_noise_read),
      .rd_valid     (chest_fring_rd_valid),
      .rd_ready     (fring_chest_rd_ready),
      .rd_addr      (chest_fring_rd_addr),
      .rd_data_valid(fring_chest_rd_data_valid),
      .outstanding  (outstanding)
  );

  // ==========================================================================
  // Correlator
  // ==========================================================================
  assign corr_start = (state == CH_CORR);
  assign acorr_hit  = acorr_ready && (acorr_mode == fseq_chest_frame.hdr_mode);
  assign ring_fill  = (state == CH_RING_FILL);

  // Window words are registered once more ahead of the lanes, because the
  // register-file read leaves too little of the cycle for a 22-bit add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid         <= 1'b0;
      win_in_range      <= 1'b0;
      win_noise_valid   <= 1'b0;
      corr_sample_valid <= 1'b0;
    end else begin
      win_valid         <= (state == CH_CORR_WAIT) && feed_take && !flush;
      win_in_range      <= (feed_offset <= win_last);
      win_noise_valid   <= win_noise_read;
      corr_sample_valid <= win_valid && !flush;
    end
  end

  // Header symbol at the same offset, +1, -1 or 0 past the header, for the
  // autocorrelation table
  always_ff @(posedge clk) begin
    hdr_sample      <= (feed_offset < (STEP_W + 1)'(length)) ? (feed_bit ? 2'b11 : 2'b01) : 2'b00;
    corr_hdr_sample <= hdr_sample;
    corr_sample     <= win_in_range ? win_rdata : '0;
  end

  dld_chest_hdr u_hdr (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_req    (tbl_req),
      .mode       (frame.hdr_mode),
      .idx_a      (corr_hdr_idx),
      .bit_a      (corr_hdr_bit),
      .idx_b      ((state == CH_NOISE_WAIT) ? noise_hdr_idx : feed_offset[LAG_W-1:0]),
      .bit_b      (feed_bit),
      .hdr_written(hdr_written)
  );

  dld_chest_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (corr_start),
      .flush       (flush),
      .hdr_length  (length),
      .sample_valid(corr_sample_valid),
      .sample      (corr_sample),
      .hdr_sample  (corr_hdr_sample),
      .hdr_idx     (corr_hdr_idx),
      .hdr_bit     (corr_hdr_bit),
      .res_valid   (corr_res_valid),
      .res_lag     (corr_res_lag),
      .res_data    (corr_res_data),
      .res_acorr   (corr_res_acorr),
      .busy        (corr_busy)
  );

  // Magnitude sum of the correlation, cleared as each correlation starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid <= 1'b0;
    end else if (state == CH_CORR) begin
      mag_valid <= 1'b0;
    end else begin
      mag_valid <= (state == CH_CORR_WAIT) && corr_res_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CH_CORR) begin
      mag_sum <= '0;
    end else begin
      mag_value <= mag_corr(corr_res_data);
      if (mag_valid) begin
        mag_sum <= mag_sum + SUM_W'(mag_value);
      end
    end
  end

  // ==========================================================================
  // Noise from the periodic part of the header
  // ==========================================================================
  assign tap_fire = chest_hdrrm_tap_valid && hdrrm_chest_tap_ready && (state == CH_TRACK);

  dld_chest_noise u_noise (
      .clk        (clk),
      .rst_n      (rst_n),
      .hdr_mode   (frame.hdr_mode),
      .length     (length),
      .frame_num  (frame.frame_num),
      .history_clear(!cfg_rx.rx_enable),
      .cleaned    (cleaned),
      .track_start(track_start),
      .tap_fire   (tap_fire),
      .tap_pos    (chest_hdrrm_tap.pos),
      .start      (state == CH_NOISE),
      .run        (state == CH_NOISE_WAIT),
      .tap_count  (tap_count),
      .list_rd_en (noise_list_rd_en),
      .list_rd_addr(noise_list_rd_addr),
      .list_rd_data(noise_list_rd_data),
      .hdr_idx    (noise_hdr_idx),
      .hdr_bit    (feed_bit),
      .read_allow (noise_allow),
      .in_valid   ((state == CH_NOISE_WAIT) && win_noise_valid),
      .in_data    (win_rdata),
      .scale      (state == CH_NOISE_SCALE),
      .start_load (noise_start_load),
      .start_value(noise_start_value),
      .window     (noise_win),
      .returned   (noise_returned),
      .pipe_busy  (noise_pipe_busy),
      .noise_var  (noise_var)
  );

  // ==========================================================================
  // Correlation and autocorrelation RAMs
  // ==========================================================================
  // The correlator writes the lags, and the cancellation the group sums of
  // its threshold past the last lag; the cancellation starts only once the
  // correlator is done.
  assign corr_ram_we   = ((state == CH_CORR_WAIT) && corr_res_valid) || cancel_corr_wr_en;
  assign corr_ram_en   = corr_ram_we || cancel_corr_rd_en;
  assign corr_ram_addr = corr_ram_we ? corr_wr_addr : cancel_corr_rd_addr;
  assign corr_wr_addr  = cancel_corr_wr_en ? cancel_corr_wr_addr : corr_res_lag;
  assign corr_wr_data  = cancel_corr_wr_en ? cancel_corr_wr_data : corr_res_data;

  // Both RAMs pack four lags per register-file row. A read in a write cycle
  // is dropped, as on the one-port RAM they replace.
  dld_ram_1r1w_pack #(
      .WORDS(CORR_WORDS),
      .WIDTH($bits(corr_t)),
      .SLOTS(4)
  ) u_corr_ram (
      .clk    (clk),
      .wr_en  (corr_ram_we),
      .wr_addr(corr_wr_addr),
      .wr_data(corr_wr_data),
      .rd_en  (corr_ram_en && !corr_ram_we),
      .rd_addr(corr_ram_addr),
      .rd_data(corr_ram_rdata)
  );

  assign acorr_ram_we = acorr_build && (state == CH_CORR_WAIT) && corr_res_valid;

  // The autocorrelation table shares its rows with the valid bits of the
  // tracked taps. Table writes come only from the correlation pass and
  // valid bits are read and written only while the taps are tracked, so the
  // two never meet. A read in a write cycle is dropped, as on the one-port
  // RAM that the table replaced.
  always_comb begin
    acorr_row_wdata       = '0;
    acorr_row_wmask       = '0;
    acorr_row_wdata.value = {HISTORY_SLOTS{corr_res_acorr}};
    for (int slot = 0; slot < HISTORY_SLOTS; slot++) begin
      acorr_row_wdata.valid[slot] = (history_lag[HISTORY_SLOT_W-1:0] == HISTORY_SLOT_W'(slot));
    end
    if (acorr_ram_we) begin
      acorr_row_wmask.value[corr_res_lag[HISTORY_SLOT_W-1:0]] = '1;
    end else begin
      acorr_row_wmask.valid = history_fresh ? '1 : acorr_row_wdata.valid;
    end
  end

  assign acorr_row_we      = acorr_ram_we || history_wr_en;
  assign acorr_row_wr_addr = acorr_ram_we ? corr_res_lag[LAG_W-1:HISTORY_SLOT_W] :
                                            history_lag[LAG_W-1:HISTORY_SLOT_W];
  assign acorr_row_re      = (cancel_acorr_rd_en || history_rd_en) && !acorr_row_we;
  assign acorr_row_rd_addr = history_rd_en ? history_lag[LAG_W-1:HISTORY_SLOT_W] :
                                             cancel_acorr_rd_addr[LAG_W-1:HISTORY_SLOT_W];

  always_ff @(posedge clk) begin
    if (acorr_row_re) begin
      acorr_rd_slot <= cancel_acorr_rd_addr[HISTORY_SLOT_W-1:0];
    end
  end

  dld_ram_1r1w_mask #(
      .WORDS(ACORR_ROWS),
      .WIDTH($bits(acorr_row_t))
  ) u_acorr_ram (
      .clk    (clk),
      .wr_en  (acorr_row_we),
      .wr_addr(acorr_row_wr_addr),
      .wr_data(acorr_row_wdata),
      .wr_mask(acorr_row_wmask),
      .rd_en  (acorr_row_re),
      .rd_addr(acorr_row_rd_addr),
      .rd_data(acorr_row_rdata)
  );

  assign acorr_ram_rdata = acorr_row_rdata.value[acorr_rd_slot];

  // ==========================================================================
  // Ghost cancellation and tracking
  // ==========================================================================
  assign corr_done = !corr_busy && !corr_res_valid && !mag_valid && !win_valid &&
                     !corr_sample_valid;
  assign cancel_start = (state == CH_CORR_WAIT) && corr_done;

  dld_chest_cancel u_cancel (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cancel_start),
      .flush        (flush),
      .hdr_mode     (frame.hdr_mode),
      .mag_sum      (mag_sum),
      .thresh_factor(cfg_chest.thresh_factor),
      .corr_rd_en   (cancel_corr_rd_en),
      .corr_rd_addr (cancel_corr_rd_addr),
      .corr_rd_data (corr_ram_rdata),
      .corr_wr_en   (cancel_corr_wr_en),
      .corr_wr_addr (cancel_corr_wr_addr),
      .corr_wr_data (cancel_corr_wr_data),
      .acorr_rd_en  (cancel_acorr_rd_en),
      .acorr_rd_addr(cancel_acorr_rd_addr),
      .acorr_rd_data(acorr_ram_rdata),
      .ext_rd_en    (cand_ext_rd_en),
      .ext_rd_addr  (cand_ext_rd_addr),
      .ext_rd_lag   (cand_rd_lag),
      .norm_load    (norm_load),
      .norm_coef    (norm_coef),
      .cand_count   (cand_count),
      .pick_count   (pick_count),
      .cand_picked  (cand_picked),
      .overflow     (cancel_overflow),
      .done         (cancel_done),
      .busy         (cancel_busy)
  );

  assign track_start = (state == CH_CANCEL) && cancel_done;
  assign cfr_start   = step_accept && (fseq_chest_step == CH_STEP_CFR_LOAD);

  dld_chest_track u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .track_start  (track_start),
      .cfr_start    (cfr_start),
      .flush        (flush),
      .history_clear(!cfg_rx.rx_enable),
      .history_rd_en(history_rd_en),
      .history_wr_en(history_wr_en),
      .history_fresh(history_fresh),
      .history_lag  (history_lag),
      .history_slots(acorr_row_rdata.valid),
      .provisional  (provisional),
      .frame_num    (frame.frame_num),
      .cfg_chest    (cfg_chest),
      .cand_count   (cand_count),
      .pick_count   (pick_count),
      .cand_picked  (cand_picked),
      .cand_rd_en   (cand_ext_rd_en),
      .cand_rd_addr (cand_ext_rd_addr),
      .cand_rd_lag  (cand_rd_lag),
      .norm_load    (norm_load),
      .norm_coef    (norm_coef),
      .tap_valid    (chest_hdrrm_tap_valid),
      .tap_ready    (hdrrm_chest_tap_ready),
      .tap_data     (chest_hdrrm_tap),
      .load_valid   (chest_xf_load_valid),
      .load_ready   (xf_chest_load_ready),
      .load_data    (chest_xf_load_data),
      .tap_count    (tap_count),
      .phase        (chest_hdrrm_phase),
      .noise_rd_en  (noise_list_rd_en),
      .noise_rd_addr(noise_list_rd_addr),
      .noise_rd_data(noise_list_rd_data),
      .done         (track_done),
      .busy         (track_busy)
  );

  // ==========================================================================
  // SNR from the tap power and the noise variance
  // ==========================================================================
  // The noise variance is written four cycles after CH_NOISE_SCALE, inside
  // the drain delay of the SNR unit
  assign noise_none = (state == CH_NOISE_WAIT) && (noise_returned == noise_total) &&
                      !noise_pipe_busy && !noise_win.valid;
  assign snr_finish = (state == CH_NOISE_SCALE) || noise_none;

  // The start value follows the tap power two cycles after a step without
  // a noise window, and reaches noise_var ahead of the SNR's log stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_none_q     <= 1'b0;
      noise_start_load <= 1'b0;
    end else begin
      noise_none_q     <= noise_none && !flush;
      noise_start_load <= noise_none_q && !flush;
    end
  end

  dld_chest_snr u_snr (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (track_start || flush),
      .tap_fire   (tap_fire),
      .tap_re     (chest_hdrrm_tap.re),
      .tap_im     (chest_hdrrm_tap.im),
      .finish     (snr_finish),
      .noise_var  (noise_var),
      .snr_db_q8  (snr_db_q8),
      .noise_start(noise_start_value),
      .done       (snr_done)
  );

  // ==========================================================================
  // Outputs toward control and eq
  // ==========================================================================
  assign chest_xf_load_exp = CIR_EXP;
  assign chest_eq_noise_var = noise_var;
  assign chest_ctrl_evt.tap_overflow = cancel_overflow;
  assign chest_ctrl_status.noise_var = noise_var;
  assign chest_ctrl_status.snr_db_q8 = snr_db_q8;
  assign chest_ctrl_status.taps = tap_count;
  assign chest_ctrl_idle                = (state == CH_IDLE) && (outstanding == '0) &&
                                          !chest_fring_rd_valid && !track_busy && !cancel_busy;

  // ==========================================================================
  // Window copy: the cleaned window of iteration 2 or the ring span
  // ==========================================================================
  // A ring step drops any window words held, which the sequencer never leaves
  assign win_rd_en = ((state == CH_CORR_WAIT) && feed_take && (feed_offset <= win_last)) ||
                     win_noise_read;

  dld_chest_win u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_enable    (cfg_rx.rx_enable),
      .length       (length),
      .open_window  ((state == CH_IDLE) || (state == CH_WIN_FILL)),
      .drop         (step_accept && (fseq_chest_step == CH_STEP_CORR)),
      .release_words(((state == CH_WIN_FILL) || (state == CH_RING_FILL)) && win_full),
      .ring_fill    (ring_fill),
      .ring_valid   (fring_chest_rd_data_valid),
      .ring_data    (fring_chest_rd_data),
      .win_valid    (hdrrm_chest_win_valid),
      .win_data     (hdrrm_chest_win_data),
      .win_ready    (chest_hdrrm_win_ready),
      .full         (win_full),
      .last         (win_last),
      .rd_en        (win_rd_en),
      .rd_addr      ((state == CH_NOISE_WAIT) ? noise_offset : feed_offset),
      .rd_data      (win_rdata)
  );

  logic unused_inputs;
  assign unused_inputs = ^{cfg_rx, frame, noise_win.recip};

endmodule
