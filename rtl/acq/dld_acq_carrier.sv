// ============================================================================
// dld_acq_carrier.sv : coarse, medium and fine carrier stages
// ============================================================================

module dld_acq_carrier
  import dld_pkg::*;
#(
    parameter int unsigned SUM_W    = 22,
    parameter int unsigned COUNT_W  = 24,
    parameter int unsigned HDR_BITS = 960
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         enable,
    input logic          [         3:0] kp_shift,
    input logic          [         3:0] ki_shift,
    input logic          [         3:0] medium_avg_frames,
    input dld_hdr_mode_e                mode,
    input logic          [HDR_BITS-1:0] hdr_bits,

    // Coarse angle requests from the state machine
    input logic                    coarse_start,
    input logic signed [SUM_W-1:0] coarse_re,
    input logic signed [SUM_W-1:0] coarse_im,

    // Restart and header windows
    input logic               carrier_clear,
    input logic               window_done,
    input logic               window_centered,
    input logic [COUNT_W-1:0] window_peak,

    // Every symbol with the symbol one core length earlier
    input logic                      lag_valid,
    input logic        [COUNT_W-1:0] lag_index,
    input dld_cplx12_t               lag_current,
    input dld_cplx12_t               lag_old,

    output logic signed [23:0] nco_freq,
    output logic               carrier_lock,
    output logic               agc_freeze,
    output logic               hdr_near
);

  localparam int unsigned ACC_W = 40;
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_W = PROD_W + 1;
  localparam int unsigned INTEG_W = 32;
  localparam int unsigned PHASE_W = 24;
  localparam int unsigned SEGMENTS = 4;

  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = -INTEG_MAX;
  localparam logic signed [ACC_W-1:0] FIT_LIMIT = ACC_W'(1 << 20);
  localparam logic signed [PHASE_W-1:0] LOCK_LIMIT = PHASE_W'(1 << 20);

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    ST_COARSE,
    ST_MEDIUM,
    ST_ALIAS,
    ST_FINE
  } stage_e;

  typedef enum logic [1:0] {
    USER_SYNC,
    USER_MEDIUM,
    USER_FINE
  } user_e;

  // ==========================================================================
  // Header geometry
  // ==========================================================================
  function automatic count_t core_offset(dld_hdr_mode_e m);
    unique case (m)
      HDR_PN420: return count_t'(82);
      HDR_PN595: return count_t'(42);
      default:   return count_t'(217);
    endcase
  endfunction

  function automatic count_t core_length(dld_hdr_mode_e m);
    return (m == HDR_PN420) ? count_t'(255) : count_t'(511);
  endfunction

  function automatic count_t header_length(dld_hdr_mode_e m);
    unique case (m)
      HDR_PN420: return count_t'(420);
      HDR_PN595: return count_t'(595);
      default:   return count_t'(945);
    endcase
  endfunction

  function automatic count_t frame_length(dld_hdr_mode_e m);
    unique case (m)
      HDR_PN420: return count_t'(4200);
      HDR_PN595: return count_t'(4375);
      default:   return count_t'(4725);
    endcase
  endfunction

  function automatic count_t peak_offset(dld_hdr_mode_e m);
    return core_offset(m) + core_length(m) - count_t'(1);
  endfunction

  // One alias of the medium estimate, 2^24 / (2 L) rounded
  function automatic logic signed [23:0] alias_step(dld_hdr_mode_e m);
    return (m == HDR_PN420) ? 24'sd32897 : 24'sd16416;
  endfunction

  // Magnitude estimate max + min/2
  function automatic logic [SUM_W:0] magnitude(logic signed [SUM_W:0] re,
                                               logic signed [SUM_W:0] im);
    logic [SUM_W:0] abs_re;
    logic [SUM_W:0] abs_im;
    abs_re = re[SUM_W] ? -re : re;
    abs_im = im[SUM_W] ? -im : im;
    return (abs_re > abs_im) ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);
  endfunction

  // ==========================================================================
  // Header tracking
  // ==========================================================================
  // A header window ends while the medium pairs of its own header are still
  // arriving, so the next header start waits in pending until this one ends.
  stage_e stage;
  count_t hdr_start;
  logic   hdr_valid;
  count_t hdr_pending;
  logic   pending_valid;
  count_t position;
  logic   hdr_last;

  assign position = lag_index - hdr_start;
  assign hdr_last = lag_valid && hdr_valid && (position == header_length(mode) - count_t'(1));

  // From 16 symbols before an expected header to 32 after it, for the burst
  // detector. hdr_start moves to the next header at the last symbol of this
  // one, so the span after the header is counted down separately.
  localparam count_t NEAR_LEAD = count_t'(16);
  localparam int unsigned NEAR_TAIL = 32;

  logic [5:0] near_left;

  assign hdr_near = (hdr_valid && (position + NEAR_LEAD < header_length(
      mode
  ) + NEAR_LEAD)) || (near_left != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_left <= '0;
    end else if (!enable || carrier_clear) begin
      near_left <= '0;
    end else if (hdr_last) begin
      near_left <= 6'(NEAR_TAIL + 1);
    end else if (lag_valid && (near_left != '0)) begin
      near_left <= near_left - 6'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_start     <= '0;
      hdr_valid     <= 1'b0;
      hdr_pending   <= '0;
      pending_valid <= 1'b0;
    end else if (!enable || carrier_clear) begin
      hdr_valid     <= 1'b0;
      pending_valid <= 1'b0;
    end else begin
      if (window_done && hdr_valid) begin
        hdr_pending   <= window_peak + frame_length(mode) - peak_offset(mode);
        pending_valid <= 1'b1;
      end else if (window_done) begin
        hdr_start <= window_peak + frame_length(mode) - peak_offset(mode);
        hdr_valid <= 1'b1;
      end

      if (hdr_last) begin
        pending_valid <= 1'b0;
        hdr_start     <= pending_valid ? hdr_pending : hdr_start + frame_length(mode);
      end
    end
  end

  // ==========================================================================
  // AGC hold over headers
  // ==========================================================================
  // The header lies 3 dB above the body and would pull the gain down inside
  // every frame, so the AGC holds from AGC_LEAD symbols before each expected
  // header for the header length and AGC_TAIL more. The AGC sees a sample 34
  // symbols before acquisition does (matched filter and half-band), and the
  // remaining 8 symbols at each end are margin.
  localparam count_t AGC_LEAD = count_t'(42);
  localparam count_t AGC_TAIL = count_t'(16);

  count_t hold_left;
  logic   hold_start;

  assign hold_start = lag_valid && hdr_valid && (lag_index + AGC_LEAD == hdr_start);
  assign agc_freeze = (hold_left != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left <= '0;
    end else if (!enable || carrier_clear) begin
      hold_left <= '0;
    end else if (hold_start) begin
      hold_left <= header_length(mode) + AGC_TAIL;
    end else if (lag_valid && agc_freeze) begin
      hold_left <= hold_left - count_t'(1);
    end
  end

  // ==========================================================================
  // Symbol pipeline: medium pairs and header phase
  // ==========================================================================
  logic                       in_medium_s0;
  logic                       in_core_s0;
  logic        [         1:0] segment_s0;
  logic                       sign_s0;
  logic                       last_core_s0;
  logic                       last_s0;
  dld_cplx12_t                current_s0;
  dld_cplx12_t                old_s0;
  logic                       valid_s1;
  logic                       valid_s2;
  logic                       valid_s3;
  logic        [         4:1] medium_pipe;
  logic                       core_s1;
  logic        [         4:1] last_core_pipe;
  logic        [         4:1] last_pipe;
  logic        [         1:0] segment_s1;
  logic                       sign_s1;
  logic signed [SAMPLE_W-1:0] mul_a1;
  logic signed [SAMPLE_W-1:0] mul_b1;
  logic signed [SAMPLE_W-1:0] mul_a2;
  logic signed [SAMPLE_W-1:0] mul_b2;
  logic signed [  PROD_W-1:0] prod_1;
  logic signed [  PROD_W-1:0] prod_2;
  logic signed [  PAIR_W-1:0] pair_re;
  logic signed [  PAIR_W-1:0] pair_im;
  logic signed [  SAMPLE_W:0] phase_re_s1;
  logic signed [  SAMPLE_W:0] phase_im_s1;
  logic signed [   ACC_W-1:0] medium_re;
  logic signed [   ACC_W-1:0] medium_im;
  logic signed [   SUM_W-1:0] seg_re         [SEGMENTS];
  logic signed [   SUM_W-1:0] seg_im         [SEGMENTS];
  logic        [         2:0] core_segment;

  assign core_segment = 3'((position - core_offset(mode)) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_medium_s0   <= 1'b0;
      in_core_s0     <= 1'b0;
      segment_s0     <= '0;
      sign_s0        <= 1'b0;
      last_core_s0   <= 1'b0;
      last_s0        <= 1'b0;
      current_s0     <= '0;
      old_s0         <= '0;
      valid_s1       <= 1'b0;
      valid_s2       <= 1'b0;
      valid_s3       <= 1'b0;
      medium_pipe    <= '0;
      core_s1        <= 1'b0;
      last_core_pipe <= '0;
      last_pipe      <= '0;
      segment_s1     <= '0;
      sign_s1        <= 1'b0;
      mul_a1         <= '0;
      mul_b1         <= '0;
      mul_a2         <= '0;
      mul_b2         <= '0;
      prod_1         <= '0;
      prod_2         <= '0;
      pair_re        <= '0;
      pair_im        <= '0;
      phase_re_s1    <= '0;
      phase_im_s1    <= '0;
    end else begin
      // Stage 0: position within the expected header
      valid_s1 <= lag_valid && hdr_valid;
      if (lag_valid) begin
        in_medium_s0 <= hdr_valid && (position >= core_length(
            mode
        )) && (position < header_length(
            mode
        ));
        in_core_s0 <= hdr_valid && (position >= core_offset(
            mode
        )) && (position < core_offset(
            mode
        ) + core_length(
            mode
        ));
        last_core_s0 <= hdr_valid && (position == peak_offset(mode));
        last_s0 <= hdr_last;
        segment_s0 <= (mode == HDR_PN420) ? core_segment[1:0] : core_segment[2:1];
        sign_s0 <= (position < count_t'(HDR_BITS)) ? hdr_bits[position[9:0]] : 1'b0;
        current_s0 <= lag_current;
        old_s0 <= lag_old;
        mul_a1 <= lag_current.re;
        mul_b1 <= lag_old.re;
        mul_a2 <= lag_current.im;
        mul_b2 <= lag_old.im;
      end

      // Stages 1 and 2: current times conj(old), two products per stage
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      medium_pipe <= {medium_pipe[3:1], valid_s1 && in_medium_s0};
      core_s1 <= valid_s1 && in_core_s0;
      last_core_pipe <= {last_core_pipe[3:1], valid_s1 && last_core_s0};
      last_pipe <= {last_pipe[3:1], valid_s1 && last_s0};
      if (valid_s1) begin
        prod_1      <= mul_a1 * mul_b1;
        prod_2      <= mul_a2 * mul_b2;
        mul_a1      <= current_s0.im;
        mul_b1      <= old_s0.re;
        mul_a2      <= current_s0.re;
        mul_b2      <= old_s0.im;
        segment_s1  <= segment_s0;
        sign_s1     <= sign_s0;
        phase_re_s1 <= (SAMPLE_W + 1)'(current_s0.re) + (SAMPLE_W + 1)'(current_s0.im);
        phase_im_s1 <= (SAMPLE_W + 1)'(current_s0.im) - (SAMPLE_W + 1)'(current_s0.re);
      end
      if (valid_s2) begin
        pair_re <= PAIR_W'(prod_1) + PAIR_W'(prod_2);
        prod_1  <= mul_a1 * mul_b1;
        prod_2  <= mul_a2 * mul_b2;
      end
      if (valid_s3) begin
        pair_im <= PAIR_W'(prod_1) - PAIR_W'(prod_2);
      end
    end
  end

  // ==========================================================================
  // Angle requests, one CORDIC shared with the state machine
  // ==========================================================================
  logic                    cordic_start;
  logic                    cordic_done;
  logic signed [SUM_W-1:0] cordic_re;
  logic signed [SUM_W-1:0] cordic_im;
  logic signed [     23:0] cordic_angle;
  user_e                   cordic_user;

  dld_acq_cordic #(
      .IN_W(SUM_W)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .in_re(cordic_re),
      .in_im(cordic_im),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  // ==========================================================================
  // Accumulators, normalization and stage control
  // ==========================================================================
  logic        [        3:0] medium_count;
  logic                      normalizing;
  logic                      medium_fits;
  logic signed [    SUM_W:0] sum_re_01;
  logic signed [    SUM_W:0] sum_im_01;
  logic signed [    SUM_W:0] sum_re_23;
  logic signed [    SUM_W:0] sum_im_23;
  logic signed [    SUM_W:0] alias_re         [3];
  logic signed [    SUM_W:0] alias_im         [3];
  logic        [    SUM_W:0] alias_mag        [3];
  logic                      alias_pending;
  logic                      alias_ready;
  logic signed [PHASE_W-1:0] theta_new;
  logic                      theta_new_valid;
  logic signed [PHASE_W-1:0] theta_prev;
  logic                      theta_prev_valid;
  logic signed [PHASE_W-1:0] delta;
  logic signed [INTEG_W-1:0] integ;
  logic signed [  INTEG_W:0] integ_sum;
  logic signed [INTEG_W-1:0] integ_limited;
  logic                      fine_angle;
  logic signed [PHASE_W-1:0] fine_prop;
  logic signed [PHASE_W-1:0] fine_integ;
  logic        [        1:0] fine_pipe;
  logic                      cand_valid;
  logic signed [    SUM_W:0] cand_re          [3];
  logic signed [    SUM_W:0] cand_im          [3];
  logic        [        3:0] medium_frames;
  logic                      alias_stepped;
  logic                      delta_inside;
  logic                      fine_skip;

  assign medium_frames = (medium_avg_frames == '0) ? 4'd1 : medium_avg_frames;
  assign medium_fits   = (medium_re < FIT_LIMIT) && (medium_re >= -FIT_LIMIT) &&
      (medium_im < FIT_LIMIT) && (medium_im >= -FIT_LIMIT);
  assign delta_inside = (delta > -LOCK_LIMIT) && (delta < LOCK_LIMIT);
  assign fine_skip = carrier_lock && !delta_inside;
  assign fine_angle = cordic_done && (cordic_user != USER_SYNC) && (cordic_user != USER_MEDIUM);

  // Integrator limit
  always_comb begin
    if (integ_sum > (INTEG_W + 1)'(INTEG_MAX)) begin
      integ_limited = INTEG_MAX;
    end else if (integ_sum < (INTEG_W + 1)'(INTEG_MIN)) begin
      integ_limited = INTEG_MIN;
    end else begin
      integ_limited = integ_sum[INTEG_W-1:0];
    end
  end

  // Candidate k turns segment s back by k quarter turns: (-j)^(k s)
  always_comb begin
    sum_re_01 = (SUM_W + 1)'(seg_re[0]) + (SUM_W + 1)'(seg_re[1]);
    sum_im_01 = (SUM_W + 1)'(seg_im[0]) + (SUM_W + 1)'(seg_im[1]);
    sum_re_23 = (SUM_W + 1)'(seg_re[2]) + (SUM_W + 1)'(seg_re[3]);
    sum_im_23 = (SUM_W + 1)'(seg_im[2]) + (SUM_W + 1)'(seg_im[3]);
    alias_re[0] = (SUM_W + 1)'(seg_re[0]) + (SUM_W + 1)'(seg_im[1]) - (SUM_W + 1)'(seg_re[2]) -
        (SUM_W + 1)'(seg_im[3]);
    alias_im[0] = (SUM_W + 1)'(seg_im[0]) - (SUM_W + 1)'(seg_re[1]) - (SUM_W + 1)'(seg_im[2]) +
        (SUM_W + 1)'(seg_re[3]);
    alias_re[1] = sum_re_01 + sum_re_23;
    alias_im[1] = sum_im_01 + sum_im_23;
    alias_re[2] = (SUM_W + 1)'(seg_re[0]) - (SUM_W + 1)'(seg_im[1]) - (SUM_W + 1)'(seg_re[2]) +
        (SUM_W + 1)'(seg_im[3]);
    alias_im[2] = (SUM_W + 1)'(seg_im[0]) + (SUM_W + 1)'(seg_re[1]) - (SUM_W + 1)'(seg_im[2]) -
        (SUM_W + 1)'(seg_re[3]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage            <= ST_COARSE;
      nco_freq         <= '0;
      carrier_lock     <= 1'b0;
      medium_re        <= '0;
      medium_im        <= '0;
      seg_re           <= '{default: '0};
      seg_im           <= '{default: '0};
      medium_count     <= '0;
      normalizing      <= 1'b0;
      alias_pending    <= 1'b0;
      alias_ready      <= 1'b0;
      alias_mag        <= '{default: '0};
      alias_stepped    <= 1'b0;
      theta_new        <= '0;
      theta_new_valid  <= 1'b0;
      theta_prev       <= '0;
      theta_prev_valid <= 1'b0;
      delta            <= '0;
      integ            <= '0;
      integ_sum        <= '0;
      fine_prop        <= '0;
      fine_integ       <= '0;
      fine_pipe        <= '0;
      cand_valid       <= 1'b0;
      cand_re          <= '{default: '0};
      cand_im          <= '{default: '0};
      cordic_start     <= 1'b0;
      cordic_re        <= '0;
      cordic_im        <= '0;
      cordic_user      <= USER_SYNC;
    end else if (!enable || carrier_clear) begin
      stage            <= ST_COARSE;
      nco_freq         <= '0;
      carrier_lock     <= 1'b0;
      medium_re        <= '0;
      medium_im        <= '0;
      medium_count     <= '0;
      normalizing      <= 1'b0;
      alias_pending    <= 1'b0;
      alias_ready      <= 1'b0;
      alias_stepped    <= 1'b0;
      theta_new_valid  <= 1'b0;
      theta_prev_valid <= 1'b0;
      integ            <= '0;
      cordic_start     <= 1'b0;
      fine_pipe        <= '0;
      seg_re           <= '{default: '0};
      seg_im           <= '{default: '0};
    end else begin
      cordic_start <= 1'b0;
      alias_ready  <= 1'b0;
      fine_pipe    <= {fine_pipe[0], 1'b0};

      // The first window end fixes the header positions, and every tracked
      // header starts after it.
      if (window_done && stage == ST_COARSE) begin
        stage        <= ST_MEDIUM;
        medium_re    <= '0;
        medium_im    <= '0;
        medium_count <= '0;
      end

      // Medium pairs of whole headers only
      if (medium_pipe[3] && stage == ST_MEDIUM) begin
        medium_re <= medium_re + ACC_W'(pair_re);
      end
      if (medium_pipe[4] && stage == ST_MEDIUM) begin
        medium_im <= medium_im + ACC_W'(pair_im);
      end

      // Header phase per core segment, cleared after each header
      if (core_s1) begin
        for (int g = 0; g < SEGMENTS; g++) begin
          if (segment_s1 == 2'(g)) begin
            seg_re[g] <= seg_re[g] + (sign_s1 ? -SUM_W'(phase_re_s1) : SUM_W'(phase_re_s1));
            seg_im[g] <= seg_im[g] + (sign_s1 ? -SUM_W'(phase_im_s1) : SUM_W'(phase_im_s1));
          end
        end
      end
      if (last_pipe[4]) begin
        seg_re <= '{default: '0};
        seg_im <= '{default: '0};
      end

      // Angle of the state machine's peak while coarse
      if (coarse_start && stage == ST_COARSE) begin
        cordic_start  <= 1'b1;
        cordic_re     <= coarse_re;
        cordic_im     <= coarse_im;
        cordic_user   <= USER_SYNC;
      end

      if (cordic_done) begin
        unique case (cordic_user)
          USER_SYNC: begin
            nco_freq <= nco_freq + (cordic_angle >>> 1);
          end
          USER_MEDIUM: begin
            nco_freq <= nco_freq + ((mode == HDR_PN420) ? (cordic_angle >>> 9) :
                (cordic_angle >>> 10));
            stage <= ST_ALIAS;
            alias_pending <= 1'b1;
          end
          default: begin
            theta_new       <= cordic_angle;
            theta_new_valid <= !alias_stepped;
            delta           <= cordic_angle - theta_prev;
          end
        endcase
      end

      // Medium estimate after its last header: fit to the CORDIC, then angle
      if (last_pipe[4] && stage == ST_MEDIUM && !normalizing) begin
        medium_count <= medium_count + 4'd1;
        if (medium_count + 4'd1 >= medium_frames) begin
          normalizing <= 1'b1;
        end
      end
      if (normalizing) begin
        if (medium_fits) begin
          normalizing  <= 1'b0;
          cordic_start <= 1'b1;
          cordic_re    <= SUM_W'(medium_re);
          cordic_im    <= SUM_W'(medium_im);
          cordic_user  <= USER_MEDIUM;
        end else begin
          medium_re <= medium_re >>> 1;
          medium_im <= medium_im >>> 1;
        end
      end

      // Alias test and header phase at the end of the core, the candidates
      // registered ahead of their magnitudes
      cand_valid <= last_core_pipe[4];
      if (last_core_pipe[4]) begin
        cand_re <= alias_re;
        cand_im <= alias_im;
      end
      if (cand_valid && (stage == ST_FINE || (stage == ST_ALIAS && alias_pending))) begin
        cordic_start <= 1'b1;
        cordic_re    <= SUM_W'(cand_re[1]);
        cordic_im    <= SUM_W'(cand_im[1]);
        cordic_user  <= USER_FINE;
      end
      if (cand_valid && stage == ST_ALIAS && alias_pending) begin
        alias_mag[0] <= magnitude(cand_re[0], cand_im[0]);
        alias_mag[1] <= magnitude(cand_re[1], cand_im[1]);
        alias_mag[2] <= magnitude(cand_re[2], cand_im[2]);
        alias_ready  <= 1'b1;
      end

      // The alias header's own phase starts the fine loop, unless the alias
      // step turned the NCO after it was taken.
      if (alias_ready) begin
        alias_pending    <= 1'b0;
        stage            <= ST_FINE;
        theta_prev_valid <= 1'b0;
        if (alias_mag[0] > alias_mag[1] && alias_mag[0] >= alias_mag[2]) begin
          nco_freq      <= nco_freq + alias_step(mode);
          alias_stepped <= 1'b1;
        end else if (alias_mag[2] > alias_mag[1] && alias_mag[2] > alias_mag[0]) begin
          nco_freq      <= nco_freq - alias_step(mode);
          alias_stepped <= 1'b1;
        end
      end

      // Fine loop at the end of the header window
      if (window_done && stage == ST_FINE) begin
        alias_stepped    <= 1'b0;
        theta_new_valid  <= 1'b0;
        theta_prev       <= theta_new;
        theta_prev_valid <= theta_new_valid && window_centered;
        // delta is a register, written with theta_new and theta_prev, so
        // the integrator sum does not wait on the subtraction.
        delta            <= fine_angle ? cordic_angle - theta_new : '0;
        // A phase step looks like one frame of large frequency error, so
        // the first delta outside the lock range after lock only drops lock.
        if (theta_new_valid && window_centered && theta_prev_valid && fine_skip) begin
          carrier_lock <= 1'b0;
        end else if (theta_new_valid && window_centered && theta_prev_valid) begin
          integ_sum    <= (INTEG_W + 1)'(integ) + (INTEG_W + 1)'(delta);
          fine_prop    <= PHASE_W'(delta >>> (kp_shift + 5'd9));
          fine_pipe[0] <= 1'b1;
          carrier_lock <= delta_inside;
        end
      end
      if (fine_pipe[0]) begin
        integ      <= integ_limited;
        fine_integ <= PHASE_W'(integ_limited >>> (ki_shift + 5'd9));
      end
      if (fine_pipe[1]) begin
        nco_freq <= nco_freq + fine_prop + fine_integ;
      end
    end
  end

endmodule
