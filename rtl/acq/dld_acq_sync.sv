// ============================================================================
// dld_acq_sync.sv : receiver state machine and ring writer
// ============================================================================

module dld_acq_sync
  import dld_pkg::*;
#(
    parameter int unsigned SUM_W    = 22,
    parameter int unsigned HDR_BITS = 960
) (
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input dld_cfg_rx_t  cfg_rx,
    input dld_cfg_acq_t cfg_acq,

    // Header reference loading
    output logic                         load_start,
    output dld_hdr_mode_e                load_mode,
    input  logic                         load_done,
    input  logic          [HDR_BITS-1:0] hdr_bits,

    // Symbols and correlation results
    input logic                    sym_accept,
    input logic                    sym_drop,
    input logic                    fe_loss,
    input logic                    sample_gap,
    input dld_cplx12_t             sym,
    input logic                    corr_valid,
    input logic signed [SUM_W-1:0] corr_re,
    input logic signed [SUM_W-1:0] corr_im,
    input logic        [SUM_W-1:0] corr_mag,
    input logic                    corr_above,
    input logic        [     11:0] gain,

    // Frame ring
    output logic          acq_ring_valid,
    output dld_acq_ring_t acq_ring_data,
    input  logic          fring_acq_overrun,

    // Carrier stages
    output logic                    coarse_start,
    output logic signed [SUM_W-1:0] coarse_re,
    output logic signed [SUM_W-1:0] coarse_im,
    output logic                    carrier_clear,
    output logic                    window_done,
    output logic                    window_centered,
    output logic        [     23:0] window_peak,
    output logic                    lag_valid,
    output logic        [     23:0] lag_index,
    output dld_cplx12_t             lag_current,
    output dld_cplx12_t             lag_old,
    input  logic                    carrier_lock,
    input  logic signed [     23:0] nco_freq,

    output logic            window_tick,
    output logic            search_span,
    input  logic            timing_lock,
    input  logic            timing_moved,
    output dld_acq_evt_t    evt,
    output dld_acq_status_t status
);

  localparam int unsigned COUNT_W = 24;
  localparam int unsigned DELAY = 1023;
  localparam int unsigned DELAY_W = 10;
  localparam int unsigned WINDOW_HALF = 2;
  localparam int unsigned LOSS_SPAN = 64;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned ROWS = (DELAY + 1) / SLOTS;
  localparam int unsigned ROW_W = DELAY_W - 3;

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [2:0] {
    SY_IDLE,
    SY_LOAD,
    SY_SEARCH,
    SY_CONFIRM,
    SY_SYNC
  } sync_state_e;

  function automatic count_t frame_length(dld_hdr_mode_e mode);
    unique case (mode)
      HDR_PN420: return count_t'(4200);
      HDR_PN595: return count_t'(4375);
      default:   return count_t'(4725);
    endcase
  endfunction

  // Distance from a header's first symbol to its correlation peak
  function automatic count_t peak_offset(dld_hdr_mode_e mode);
    unique case (mode)
      HDR_PN420: return count_t'(336);
      HDR_PN595: return count_t'(552);
      default:   return count_t'(727);
    endcase
  endfunction

  // The first crossing may be a partial peak of either cyclic extension, so
  // the search takes the largest result over nearly a frame. The window one
  // frame after the chosen peak then still lies ahead.
  function automatic count_t peak_span(dld_hdr_mode_e mode);
    return frame_length(mode) - count_t'(4);
  endfunction

  // Largest channel impulse response span, the header length
  function automatic count_t response_span(dld_hdr_mode_e mode);
    unique case (mode)
      HDR_PN420: return count_t'(420);
      HDR_PN595: return count_t'(595);
      default:   return count_t'(945);
    endcase
  endfunction

  function automatic dld_hdr_mode_e next_mode(dld_hdr_mode_e mode);
    unique case (mode)
      HDR_PN420: return HDR_PN595;
      HDR_PN595: return HDR_PN945;
      default:   return HDR_PN420;
    endcase
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  sync_state_e               state;
  dld_hdr_mode_e             mode;
  count_t                    result_index;
  count_t                    dwell;
  count_t                    peak_index;
  count_t                    best_index;
  logic          [SUM_W-1:0] best_mag;
  logic signed   [SUM_W-1:0] best_re;
  logic signed   [SUM_W-1:0] best_im;
  logic                      best_found;
  logic                      recheck;
  count_t                    span;
  logic          [      3:0] confirms;
  logic          [      3:0] misses;
  count_t                    rel;
  logic                      above;
  logic                      window_end;
  logic                      in_window;
  logic                      search_take;
  logic                      search_done;
  logic                      window_take;
  count_t                    window_best;
  logic                      first_window;
  count_t                    confirm_peak;
  logic                      lag_read;
  dld_acq_evt_t              pulse;

  // Fields of the other submodules
  logic                      unused_cfg;

  assign unused_cfg = ^{cfg_rx.rx_enable, cfg_rx.auto_mode,
                        cfg_acq.search_thresh, cfg_acq.carrier_kp_shift, cfg_acq.carrier_ki_shift,
                        cfg_acq.medium_avg_frames, cfg_acq.timing_kp_shift,
                        cfg_acq.timing_ki_shift};

  assign above = corr_above;
  assign rel = result_index - peak_index;
  assign in_window = (rel >= frame_length(
      mode
  ) - count_t'(WINDOW_HALF)) && (rel <= frame_length(
      mode
  ) + count_t'(WINDOW_HALF));
  assign window_end = (rel == frame_length(mode) + count_t'(WINDOW_HALF));
  assign window_tick = corr_valid && in_window && window_end && (state == SY_SYNC);

  assign search_done = best_found && (span == peak_span(mode));
  assign search_span = (state == SY_SEARCH) && best_found;
  assign search_take = (state == SY_SEARCH) && corr_valid && !search_done && above &&
      (corr_mag > best_mag);
  assign window_take = above && (!best_found || corr_mag > best_mag);
  assign window_best = window_take ? result_index : best_index;

  // ==========================================================================
  // First path
  // ==========================================================================
  // A 0 dB echo gives two equal peaks, and the later one must not set the
  // frame timing, so the earliest path within one response span before the
  // next header's peak is kept.
  logic                    path_active;
  logic                    path_clear;
  logic                    path_found;
  count_t                  path_index;
  logic                    path_read;
  logic        [ROW_W-1:0] path_row;
  dld_cplx12_t [SLOTS-1:0] delay_row;

  assign path_active = ((state == SY_SEARCH) && best_found) ||
      ((state == SY_CONFIRM) && first_window);
  assign path_clear = !enable || !path_active || search_take ||
      ((state == SY_SEARCH) && (fe_loss || timing_moved));

  dld_acq_path #(
      .SUM_W   (SUM_W),
      .COUNT_W (COUNT_W),
      .HDR_BITS(HDR_BITS),
      .ROW_W   (ROW_W),
      .SLOTS   (SLOTS)
  ) u_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .mode        (mode),
      .hdr_bits    (hdr_bits),
      .peak_take   (search_take),
      .gain        (gain),
      .path_clear  (path_clear),
      .path_ref    ((state == SY_SEARCH) ? best_index : peak_index),
      .corr_valid  (corr_valid),
      .corr_mag    (corr_mag),
      .corr_above  (corr_above),
      .result_index(result_index),
      .port_free   (!sym_accept && !lag_read),
      .row_read    (path_read),
      .row_addr    (path_row),
      .row_data    (delay_row),
      .path_found  (path_found),
      .path_index  (path_index)
  );

  // The first window takes the first path once its own peak confirms the frame
  assign confirm_peak = (first_window && path_found) ? path_index : window_best;

  // ==========================================================================
  // Header and carrier state machine
  // ==========================================================================
  logic   hdr_schedule;
  count_t hdr_schedule_at;
  logic   hdr_schedule_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= SY_IDLE;
      mode              <= HDR_PN420;
      result_index      <= '0;
      dwell             <= '0;
      peak_index        <= '0;
      best_index        <= '0;
      best_mag          <= '0;
      best_re           <= '0;
      best_im           <= '0;
      best_found        <= 1'b0;
      first_window      <= 1'b0;
      recheck           <= 1'b0;
      span              <= '0;
      confirms          <= '0;
      misses            <= '0;
      coarse_start      <= 1'b0;
      carrier_clear     <= 1'b0;
      window_done       <= 1'b0;
      window_centered   <= 1'b0;
      window_peak       <= '0;
      load_start        <= 1'b0;
      hdr_schedule      <= 1'b0;
      hdr_schedule_at   <= '0;
      hdr_schedule_lost <= 1'b0;
      pulse.sync_found  <= 1'b0;
      pulse.sync_lost   <= 1'b0;
    end else if (!enable) begin
      state            <= SY_IDLE;
      result_index     <= '0;
      first_window     <= 1'b0;
      coarse_start     <= 1'b0;
      carrier_clear    <= 1'b0;
      window_done      <= 1'b0;
      load_start       <= 1'b0;
      hdr_schedule     <= 1'b0;
      pulse.sync_found <= 1'b0;
      pulse.sync_lost  <= 1'b0;
    end else begin
      coarse_start     <= 1'b0;
      carrier_clear    <= 1'b0;
      window_done      <= 1'b0;
      load_start       <= 1'b0;
      hdr_schedule     <= 1'b0;
      pulse.sync_found <= 1'b0;
      pulse.sync_lost  <= 1'b0;

      if (corr_valid) begin
        result_index <= result_index + count_t'(1);
      end

      unique case (state)
        SY_IDLE: begin
          mode       <= cfg_rx.hdr_auto ? HDR_PN420 : cfg_rx.hdr_forced;
          load_start <= 1'b1;
          state      <= SY_LOAD;
        end

        SY_LOAD: begin
          if (load_done) begin
            dwell      <= '0;
            span       <= '0;
            best_found <= 1'b0;
            best_mag   <= '0;
            state      <= SY_SEARCH;
          end
        end

        // Largest result over nearly a frame from the first crossing
        SY_SEARCH: begin
          if (corr_valid) begin
            dwell <= dwell + count_t'(1);
            if (search_done) begin
              peak_index   <= best_index;
              first_window <= 1'b1;
              confirms     <= '0;
              coarse_start <= 1'b1;
              best_found   <= 1'b0;
              best_mag     <= '0;
              span         <= '0;
              state        <= SY_CONFIRM;
            end else begin
              if (search_take) begin
                best_mag   <= corr_mag;
                best_re    <= corr_re;
                best_im    <= corr_im;
                best_index <= result_index;
              end
              if (best_found || above) begin
                best_found <= 1'b1;
                span       <= span + count_t'(1);
              end else if (cfg_rx.hdr_auto && dwell >= frame_length(mode) + count_t'(511)) begin
                mode       <= next_mode(mode);
                load_start <= 1'b1;
                state      <= SY_LOAD;
              end
            end
          end

          // Samples lost in the front end, or the symbol instants moved by a
          // quarter symbol: positions so far no longer hold
          if (fe_loss || timing_moved) begin
            dwell      <= '0;
            best_found <= 1'b0;
            best_mag   <= '0;
            span       <= '0;
          end
        end

        // Peaks one frame apart
        SY_CONFIRM, SY_SYNC: begin
          if (corr_valid && in_window) begin
            if (window_take) begin
              best_found <= 1'b1;
              best_mag   <= corr_mag;
              best_re    <= corr_re;
              best_im    <= corr_im;
              best_index <= result_index;
            end
            if (window_end) begin
              best_found   <= 1'b0;
              best_mag     <= '0;
              first_window <= 1'b0;
              if (best_found || above) begin
                peak_index      <= confirm_peak;
                window_done     <= 1'b1;
                window_peak     <= confirm_peak;
                window_centered <= confirm_peak == peak_index + frame_length(mode);
                misses          <= '0;
                recheck         <= 1'b0;
                if (state == SY_CONFIRM) begin
                  confirms <= confirms + 4'd1;
                  if (confirms + 4'd1 >= cfg_acq.confirm_frames) begin
                    pulse.sync_found <= 1'b1;
                    state            <= SY_SYNC;
                  end
                end
                hdr_schedule <= (state == SY_SYNC) || (confirms + 4'd1 >= cfg_acq.confirm_frames);
                hdr_schedule_at <= confirm_peak - peak_offset(mode);
                hdr_schedule_lost <= 1'b0;
              end else if (state == SY_CONFIRM && cfg_rx.hdr_auto) begin
                // PN595 and PN945 share their core, so a header of either
                // gives full peaks in the other's search and only the frame
                // period tells them apart
                carrier_clear <= 1'b1;
                mode          <= next_mode(mode);
                load_start    <= 1'b1;
                state         <= SY_LOAD;
              end else if (state == SY_CONFIRM) begin
                dwell         <= '0;
                carrier_clear <= 1'b1;
                state         <= SY_SEARCH;
              end else begin
                peak_index        <= peak_index + frame_length(mode);
                window_done       <= 1'b1;
                window_peak       <= peak_index + frame_length(mode);
                window_centered   <= 1'b0;
                misses            <= misses + 4'd1;
                hdr_schedule      <= 1'b1;
                hdr_schedule_at   <= peak_index + frame_length(mode) - peak_offset(mode);
                hdr_schedule_lost <= 1'b1;
                // Left scheduled so its frame counts lost. sync_lost stops the writer.
                if (recheck || misses + 4'd1 >= cfg_acq.loss_frames) begin
                  pulse.sync_lost <= 1'b1;
                  carrier_clear   <= 1'b1;
                  window_done     <= 1'b0;
                  dwell           <= '0;
                  state           <= SY_SEARCH;
                end
              end
            end
          end
        end

        default: state <= SY_IDLE;
      endcase

      // After a front end loss the next window alone decides sync
      if (fe_loss && state == SY_SYNC) begin
        recheck <= 1'b1;
      end else if (state != SY_SYNC) begin
        recheck <= 1'b0;
      end

      // Positions before a tuner reset say nothing about those after it
      if (sample_gap && (state == SY_CONFIRM || state == SY_SYNC)) begin
        pulse.sync_found <= 1'b0;
        pulse.sync_lost  <= (state == SY_SYNC);
        hdr_schedule     <= 1'b0;
        window_done      <= 1'b0;
        carrier_clear    <= 1'b1;
        best_found       <= 1'b0;
        best_mag         <= '0;
        dwell            <= '0;
        state            <= SY_SEARCH;
      end
    end
  end

  assign load_mode = mode;
  assign coarse_re = best_re;
  assign coarse_im = best_im;

  // ==========================================================================
  // Ring writer: symbols delayed by 1,023 so that a header is known before
  // its first symbol leaves the delay line
  // ==========================================================================
  count_t                                       sym_index;
  dld_cplx12_t                                  delayed;
  logic                                         delayed_valid;
  count_t                                       delayed_index;
  logic                                         writing;
  logic                                         hdr_pending;
  count_t                                       hdr_at;
  logic                                         hdr_lost;
  logic                                         frame_lost_flag;
  dld_frame_num_t                               frame_num;
  logic                                         hdr_now;
  logic                                         loss_pending;
  count_t                                       loss_at;
  count_t                                       loss_offset;
  logic                                         loss_now;
  logic           [DELAY_W-1:0]                 lag_addr;
  logic                                         ring_valid;
  dld_acq_ring_t                                ring_data;
  logic                                         unused_ring_mode;

  // Eight symbols per register-file row. The read one symbol ahead of the
  // write may share its row and then takes the old row, which still holds
  // the symbol wanted. The first path check reads whole rows in cycles that
  // neither of the other reads uses.
  dld_cplx12_t    [  SLOTS-1:0]                 delay_wdata;
  logic           [  SLOTS-1:0][2*SAMPLE_W-1:0] delay_wmask;
  logic                                         delay_read;
  logic           [  ROW_W-1:0]                 delay_raddr;
  logic           [        2:0]                 delay_slot;
  logic           [DELAY_W-1:0]                 delay_word;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      delay_wdata[slot] = sym;
      delay_wmask[slot] = {(2 * SAMPLE_W) {sym_index[2:0] == 3'(slot)}};
    end
  end

  assign delay_read  = sym_accept || lag_read || path_read;
  assign delay_word  = lag_read ? lag_addr : sym_index[DELAY_W-1:0] + DELAY_W'(1);
  assign delay_raddr = (sym_accept || lag_read) ? delay_word[DELAY_W-1:3] : path_row;

  always_ff @(posedge clk) begin
    if (sym_accept || lag_read) begin
      delay_slot <= delay_word[2:0];
    end
  end

  dld_ram_1r1w_mask #(
      .WORDS(ROWS),
      .WIDTH(SLOTS * 2 * SAMPLE_W)
  ) u_delay (
      .clk    (clk),
      .wr_en  (sym_accept),
      .wr_addr(sym_index[DELAY_W-1:3]),
      .wr_data(delay_wdata),
      .wr_mask(delay_wmask),
      .rd_en  (delay_read),
      .rd_addr(delay_raddr),
      .rd_data(delay_row)
  );

  assign delayed = delay_row[delay_slot];

  // The symbol one core length back is read in the cycle after the delay
  // line's own read, whose word the ring register has taken by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_read    <= 1'b0;
      lag_valid   <= 1'b0;
      lag_index   <= '0;
      lag_current <= '0;
    end else begin
      lag_read  <= sym_accept && enable;
      lag_valid <= lag_read && enable;
      if (sym_accept) begin
        lag_current <= sym;
        lag_index   <= sym_index;
      end
    end
  end

  assign lag_addr = sym_index[DELAY_W-1:0] - DELAY_W'(1) -
      ((mode == HDR_PN420) ? DELAY_W'(255) : DELAY_W'(511));
  assign lag_old = delayed;

  // A front end loss is placed at the symbol count of its event. The front
  // end's own delay is not known exactly, so the mark covers the next 64
  // symbols as well and may reach into the following frame.
  assign hdr_now = delayed_valid && hdr_pending && (delayed_index == hdr_at);
  assign loss_offset = delayed_index - loss_at;
  assign loss_now = delayed_valid && loss_pending && (loss_offset < count_t'(LOSS_SPAN));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_index          <= '0;
      delayed_valid      <= 1'b0;
      delayed_index      <= '0;
      writing            <= 1'b0;
      hdr_pending        <= 1'b0;
      hdr_at             <= '0;
      hdr_lost           <= 1'b0;
      frame_lost_flag    <= 1'b0;
      loss_pending       <= 1'b0;
      loss_at            <= '0;
      frame_num          <= '0;
      ring_valid         <= 1'b0;
      ring_data          <= '0;
      pulse.frame_start  <= 1'b0;
      pulse.frame_lost   <= 1'b0;
      pulse.ring_overrun <= 1'b0;
    end else if (!enable) begin
      sym_index          <= '0;
      delayed_valid      <= 1'b0;
      writing            <= 1'b0;
      hdr_pending        <= 1'b0;
      loss_pending       <= 1'b0;
      ring_valid         <= 1'b0;
      pulse.frame_start  <= 1'b0;
      pulse.frame_lost   <= 1'b0;
      pulse.ring_overrun <= 1'b0;
    end else begin
      if (sym_accept) begin
        sym_index <= sym_index + count_t'(1);
      end
      delayed_valid <= sym_accept && (sym_index >= count_t'(DELAY));
      delayed_index <= sym_index - count_t'(DELAY);

      if (pulse.sync_lost) begin
        hdr_pending <= 1'b0;
      end else if (hdr_schedule) begin
        hdr_pending <= 1'b1;
        hdr_at      <= hdr_schedule_at;
        hdr_lost    <= hdr_schedule_lost;
      end else if (hdr_now) begin
        hdr_pending <= 1'b0;
      end

      if (pulse.sync_lost) begin
        writing <= 1'b0;
      end else if (hdr_now) begin
        writing <= 1'b1;
      end

      // Ring samples with their tags
      ring_valid <= delayed_valid && (writing || hdr_now) && !pulse.sync_lost;
      ring_data.sample <= delayed;
      ring_data.tag.hdr_start <= hdr_now;
      ring_data.tag.hdr_mode <= mode;
      ring_data.tag.frame_num <= (hdr_now && writing) ? frame_num + 1'b1 :
          (hdr_now ? '0 : frame_num);
      ring_data.tag.lost <= (hdr_now ? hdr_lost : frame_lost_flag) || loss_now;

      // A missed header also loses the frame before it, whose tail is still
      // in the delay line, because that frame's reconstruction needs it
      if (hdr_now) begin
        frame_num       <= writing ? frame_num + 1'b1 : '0;
        frame_lost_flag <= hdr_lost || loss_now;
      end else if (sym_drop || loss_now || (hdr_schedule && hdr_schedule_lost)) begin
        frame_lost_flag <= 1'b1;
      end

      // Front end losses, the first one kept until the ring passes it
      if (fe_loss && !loss_pending) begin
        loss_pending <= 1'b1;
        loss_at      <= sym_index;
      end else if (loss_now && loss_offset == count_t'(LOSS_SPAN - 1)) begin
        loss_pending <= 1'b0;
      end

      pulse.frame_start <= hdr_now;
      pulse.ring_overrun <= fring_acq_overrun;
      pulse.frame_lost   <= fring_acq_overrun || sym_drop || fe_loss ||
          (hdr_schedule && hdr_schedule_lost);
    end
  end

  // Outputs registered in the last enabled cycle are dropped in the first
  // cycle of a stop, in which no unit may offer a word
  assign acq_ring_valid = ring_valid && enable;
  assign evt            = enable ? pulse : '0;

  // The mode is added in the write cycle, where evt.frame_start commits it
  // on the configuration bus. Only the header's copy is used.
  always_comb begin
    acq_ring_data              = ring_data;
    acq_ring_data.tag.mode     = cfg_rx.mode;
    acq_ring_data.tag.two_iter = cfg_rx.two_iter;
  end

  assign unused_ring_mode    = ^{ring_data.tag.mode, ring_data.tag.two_iter};

  // ==========================================================================
  // Status
  // ==========================================================================
  assign status.signal_lock  = (state == SY_CONFIRM) || (state == SY_SYNC);
  assign status.frame_sync   = (state == SY_SYNC);
  assign status.carrier_lock = (state == SY_SYNC) && carrier_lock;
  assign status.timing_lock  = timing_lock;
  assign status.hdr_mode     = mode;
  assign status.carrier_freq = nco_freq;

endmodule
