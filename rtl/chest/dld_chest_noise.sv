// ============================================================================
// dld_chest_noise.sv : noise variance from the header
// ============================================================================

module dld_chest_noise
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  dld_hdr_mode_e                  hdr_mode,
    input  lag_t                           length,
    input  dld_frame_num_t                 frame_num,
    input  logic                           history_clear,
    input  logic                           cleaned,
    input  logic                           track_start,
    input  logic                           tap_fire,
    input  lag_t                           tap_pos,
    input  logic                           start,
    input  logic                           run,
    input  logic          [CAND_CNT_W-1:0] tap_count,
    output logic                           list_rd_en,
    output logic          [CAND_IDX_W-1:0] list_rd_addr,
    input  tap_entry_t                     list_rd_data,
    output lag_t                           hdr_idx,
    input  logic                           hdr_bit,
    output logic                           read_allow,
    input  logic                           in_valid,
    input  dld_cplx12_t                    in_data,
    input  logic                           scale,
    input  logic                           start_load,
    input  logic          [          15:0] start_value,
    output noise_win_t                     window,
    output logic          [NOISE_PAIR_W:0] returned,
    output logic                           pipe_busy,
    output logic          [          15:0] noise_var
);

  localparam int unsigned PROD_W = NOISE_SUM_W + NOISE_RECIP_W;
  localparam int unsigned LOW_W = NOISE_SUM_W + 4;
  localparam int unsigned SCALED_W = PROD_W - 16;
  localparam int unsigned PROJ_TAPS = 8;
  localparam int unsigned PROJ_W = DIFF_W + 8;
  localparam int unsigned PROJ_HALF = 10;
  localparam int unsigned POWER_W = 2 * PROJ_W + 4;

  logic                          first_seen;
  dld_cplx12_t                   first;
  logic                          diff_valid;
  logic signed [     DIFF_W-1:0] diff_re;
  logic signed [     DIFF_W-1:0] diff_im;
  logic                          sq_valid;
  logic                          pair_valid;
  logic        [   2*DIFF_W-1:0] sq_re;
  logic        [   2*DIFF_W-1:0] sq_im;
  logic        [     2*DIFF_W:0] sq;
  logic        [NOISE_SUM_W-1:0] sum;
  logic                          scale_q;
  logic                          scale_qq;
  logic                          scale_qqq;
  logic        [     PROD_W-1:0] scale_high;
  logic        [      LOW_W-1:0] scale_low;
  logic        [     PROD_W-1:0] scale_upper;
  logic        [      LOW_W-1:0] scale_lower;
  logic        [   SCALED_W-1:0] scale_product;
  logic        [NOISE_SUM_W-1:0] sum_final_q;
  logic      [NOISE_RECIP_W-1:0] recip_copy;
  lag_t                          tap_last;
  lag_t                          tap_early;
  lag_t                          tap_late;
  logic                          late_found;
  dld_hdr_mode_e                 place_mode;
  noise_win_t                    ring_win;
  noise_win_t                    residual_win;
  logic                          list_valid;
  logic                          acc_valid;
  logic                          acc_bit;
  logic                          acc_bit_im;
  logic signed [        TAP_W:0] acc_diff;
  logic signed [        TAP_W:0] acc_sum;
  logic                          echo_done;
  logic                          echo_wait;
  logic        [ CAND_CNT_W-1:0] echo_tap;
  lag_t                          echo_count;
  lag_t                          echo_offset;
  logic signed [     ECHO_W-1:0] echo_re;
  logic signed [     ECHO_W-1:0] echo_im;
  logic signed [   TAP_W:0]      tap_diff;
  logic signed [   TAP_W:0]      tap_sum;

  // Residual along each tap's header sequence
  logic                          proj_on;
  logic        [ CAND_IDX_W-1:0] list_idx;
  logic        [  PROJ_TAPS-1:0] proj_sign;
  logic signed [     PROJ_W-1:0] proj_re        [PROJ_TAPS];
  logic signed [     PROJ_W-1:0] proj_im        [PROJ_TAPS];
  logic                          proj_run;
  logic                          proj_done;
  logic        [            5:0] proj_step;
  logic        [            5:0] proj_last;
  logic signed [     PROJ_W-1:0] proj_value;
  logic        [     PROJ_W-1:0] proj_mag;
  logic        [     PROJ_W-1:0] proj_mag_q;
  logic                          proj_run_q;
  logic        [  PROJ_HALF-1:0] proj_a;
  logic        [  PROJ_HALF-1:0] proj_b;
  logic        [2*PROJ_HALF-1:0] proj_product;
  logic        [            1:0] proj_part;
  logic        [            1:0] proj_part_q;
  logic        [            1:0] proj_part_qq;
  logic                          proj_product_valid;
  logic        [    POWER_W-1:0] proj_power;
  logic        [    POWER_W-1:0] proj_scaled;
  logic        [NOISE_SUM_W-1:0] sum_final;
  logic                          noise_known;

  // Window steps of the frames just before this one
  logic                          window_seen;
  dld_frame_num_t                window_frame;
  dld_hdr_mode_e                 window_mode;
  logic        [            1:0] window_run;
  logic        [            1:0] run_before;
  logic        [            1:0] run_found;
  logic                          pairs_trusted;

  function automatic logic signed [DIFF_W-1:0] sat_diff(input logic signed [SAMPLE_W-1:0] a,
                                                        input logic signed [SAMPLE_W-1:0] b);
    logic signed [SAMPLE_W:0] diff;
    diff = (SAMPLE_W + 1)'(a) - (SAMPLE_W + 1)'(b);
    if (diff > (SAMPLE_W + 1)'((1 << (DIFF_W - 1)) - 1)) begin
      return DIFF_W'((1 << (DIFF_W - 1)) - 1);
    end else if (diff < -(SAMPLE_W + 1)'((1 << (DIFF_W - 1)) - 1)) begin
      return -DIFF_W'((1 << (DIFF_W - 1)) - 1);
    end
    return diff[DIFF_W-1:0];
  endfunction

  // E RN / 2^16, limited to 16 bits
  function automatic logic [15:0] sat_noise(input logic [SCALED_W-1:0] scaled);
    return (scaled[SCALED_W-1:16] != '0) ? 16'hFFFF : scaled[15:0];
  endfunction

  // (8 r - e + 4) >> 3, limited like a pair difference
  function automatic logic signed [DIFF_W-1:0] sat_residual(
      input logic signed [SAMPLE_W-1:0] sample, input logic signed [ECHO_W-1:0] echo);
    logic signed [ECHO_W+1:0] scaled;
    logic signed [ECHO_W-2:0] diff;
    scaled = ((ECHO_W + 2)'(sample) <<< 3) - (ECHO_W + 2)'(echo) + (ECHO_W + 2)'(4);
    diff = (ECHO_W - 1)'(scaled >>> 3);
    if (diff > (ECHO_W - 1)'((1 << (DIFF_W - 1)) - 1)) begin
      return DIFF_W'((1 << (DIFF_W - 1)) - 1);
    end else if (diff < -(ECHO_W - 1)'((1 << (DIFF_W - 1)) - 1)) begin
      return -DIFF_W'((1 << (DIFF_W - 1)) - 1);
    end
    return diff[DIFF_W-1:0];
  endfunction

  // The three low terms of the scale decode a copy of the reciprocal, which
  // halves the load on each window bit. The copy trails the window by one
  // cycle, and scale comes at least two cycles after the start that loads it.
  always_ff @(posedge clk) begin
    recip_copy <= window.recip;
  end

  // RN is one of the six values of the window tables, so E RN is the sum of
  // at most five shifted copies of E: 151 is 128 + 16 + 8 - 1 and 395 is
  // 256 + 128 + 8 + 2 + 1.
  always_comb begin
    scale_high = '0;
    case (window.recip)
      12'd2048: scale_high = PROD_W'(sum_final_q) << 11;
      12'd1024: scale_high = PROD_W'(sum_final_q) << 10;
      12'd512:  scale_high = PROD_W'(sum_final_q) << 9;
      12'd256:  scale_high = PROD_W'(sum_final_q) << 8;
      12'd395:  scale_high = (PROD_W'(sum_final_q) << 8) + (PROD_W'(sum_final_q) << 7);
      12'd151:  scale_high = (PROD_W'(sum_final_q) << 7) + (PROD_W'(sum_final_q) << 4);
      default:  ;
    endcase
    scale_low = '0;
    case (recip_copy)
      12'd395: scale_low = (LOW_W'(sum_final_q) << 3) + (LOW_W'(sum_final_q) << 1) +
                           LOW_W'(sum_final_q);
      12'd151: scale_low = (LOW_W'(sum_final_q) << 3) - LOW_W'(sum_final_q);
      default: ;
    endcase
  end

  assign pipe_busy = diff_valid || sq_valid || pair_valid || proj_run || proj_run_q ||
                     proj_product_valid ||
                     (proj_on && (returned == (NOISE_PAIR_W + 1)'(window.pairs)) && !proj_done);

  // ==========================================================================
  // Trust in the cleaned pairs
  // ==========================================================================
  // The cleaned pairs hold the decision errors of the previous body. Those
  // decisions are sound only when that frame's iteration 1 had the H and
  // noise of a window step of the frame before it, so the pairs are used only
  // after window steps in both previous frames.
  assign run_before    = (window_seen && (window_frame == frame_num - 1'b1) &&
                          (window_mode == hdr_mode)) ? window_run : 2'd0;
  assign pairs_trusted = (run_found == 2'd2);

  // The run is found while the taps are tracked, which keeps the frame
  // number compare off the window placement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_found    <= '0;
      window_seen  <= 1'b0;
      window_frame <= '0;
      window_mode  <= HDR_PN420;
      window_run   <= '0;
    end else begin
      if (track_start) begin
        run_found <= run_before;
      end
      if (history_clear) begin
        window_seen <= 1'b0;
        window_run  <= '0;
      end else if (start && cleaned) begin
        window_seen  <= 1'b1;
        window_frame <= frame_num;
        window_mode  <= hdr_mode;
        window_run   <= pairs_trusted ? 2'd2 : run_found + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Window placement
  // ==========================================================================
  // Taps leave in lag order. The ring step needs every tap at or before the
  // first pair. The cleaned window needs only the taps up to L - N - 1
  // there, and ends the pairs N + 1 before the first later tap.
  // The placement takes the header mode from a register of its own, away from
  // the frame register's fan-out. The frame changes only with a step request,
  // several states ahead of start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_last   <= '0;
      tap_early  <= '0;
      tap_late   <= '0;
      late_found <= 1'b0;
      window     <= '0;
      place_mode <= HDR_PN420;
    end else begin
      place_mode <= hdr_mode;
      if (track_start) begin
        tap_last   <= '0;
        tap_early  <= '0;
        late_found <= 1'b0;
      end else if (tap_fire) begin
        tap_last <= tap_pos;
        if (tap_pos < length - hdr_core(hdr_mode)) begin
          tap_early <= tap_pos;
        end else if (!late_found) begin
          tap_late   <= tap_pos;
          late_found <= 1'b1;
        end
      end
      if (start) begin
        if (ring_win.valid) begin
          window <= ring_win;
        end else if (residual_win.valid) begin
          window <= residual_win;
        end else if (cleaned && pairs_trusted) begin
          window <= noise_window(
              place_mode, span_t'(tap_early), late_found ? span_t'(tap_late) : SPAN_NONE
          );
        end else begin
          window <= ring_win;
        end
      end
    end
  end

  // Pairs clear of every data echo come first, then the header residual
  // past the last tap, then the pairs of the cleaned window
  assign ring_win     = noise_window(place_mode, span_t'(tap_last), SPAN_NONE);
  assign residual_win = residual_window(place_mode, span_t'(tap_last));

  // ==========================================================================
  // Header echo of the taps at each residual sample
  // ==========================================================================
  // Every tap is read from the tap list for each sample, and the sample is
  // requested once its echo is complete
  assign echo_done    = (echo_tap == tap_count);
  assign echo_offset  = window.first + echo_count;
  assign list_rd_en   = run && window.residual && !echo_done;
  assign list_rd_addr = echo_tap[CAND_IDX_W-1:0];
  assign hdr_idx      = echo_offset - list_rd_data.pos;
  assign read_allow   = !window.residual ||
                        (run && echo_done && !echo_wait && !list_valid && !acc_valid);
  assign tap_diff     = (TAP_W + 1)'(list_rd_data.re) - (TAP_W + 1)'(list_rd_data.im);
  assign tap_sum      = (TAP_W + 1)'(list_rd_data.re) + (TAP_W + 1)'(list_rd_data.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
      acc_valid  <= 1'b0;
      echo_wait  <= 1'b0;
      echo_tap   <= '0;
      echo_count <= '0;
    end else if (!run) begin
      list_valid <= 1'b0;
      acc_valid  <= 1'b0;
      echo_wait  <= 1'b0;
      echo_tap   <= '0;
      echo_count <= '0;
    end else begin
      list_valid <= list_rd_en;
      acc_valid  <= list_valid;
      if (list_rd_en) begin
        echo_tap <= echo_tap + 1'b1;
      end
      if (read_allow && window.residual) begin
        echo_wait <= 1'b1;
      end
      // Sample taken: clear the echo for the next offset
      if (in_valid) begin
        echo_wait  <= 1'b0;
        echo_tap   <= '0;
        echo_count <= echo_count + 1'b1;
      end
    end
  end

  // The tap and its header bit are registered before the add, because the
  // RAM read and the bit lookup fill the cycle. The imaginary rail takes its
  // own copy of the bit, loaded in every cycle so that it is not merged with
  // the other, which halves the fanout into the adds.
  always_ff @(posedge clk) begin
    acc_bit_im <= hdr_bit;
    if (run) begin
      if (list_rd_en) begin
        list_idx <= echo_tap[CAND_IDX_W-1:0];
      end
      if (list_valid && (list_idx < CAND_IDX_W'(PROJ_TAPS))) begin
        proj_sign[list_idx[2:0]] <= hdr_bit;
      end
      if (list_valid) begin
        acc_bit  <= hdr_bit;
        acc_diff <= tap_diff;
        acc_sum  <= tap_sum;
      end
    end
    if (!run || in_valid) begin
      echo_re <= '0;
      echo_im <= '0;
    end else if (acc_valid) begin
      echo_re <= acc_bit ? echo_re - ECHO_W'(acc_diff) : echo_re + ECHO_W'(acc_diff);
      echo_im <= acc_bit_im ? echo_im - ECHO_W'(acc_sum) : echo_im + ECHO_W'(acc_sum);
    end
  end

  // ==========================================================================
  // Pair differences and their energy
  // ==========================================================================

  // Pair i: offset P + i, then offset P + N + i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= 1'b0;
      diff_valid <= 1'b0;
      sq_valid   <= 1'b0;
      pair_valid <= 1'b0;
      returned   <= '0;
      noise_var  <= '0;
      scale_q    <= 1'b0;
      scale_qq   <= 1'b0;
      scale_qqq  <= 1'b0;
    end else if (start) begin
      first_seen <= 1'b0;
      diff_valid <= 1'b0;
      sq_valid   <= 1'b0;
      pair_valid <= 1'b0;
      returned   <= '0;
    end else begin
      diff_valid <= in_valid && (window.residual || first_seen);
      if (in_valid) begin
        returned <= returned + 1'b1;
      end
      if (in_valid && !window.residual) begin
        first_seen <= !first_seen;
      end
      sq_valid   <= diff_valid;
      pair_valid <= sq_valid;
      scale_q    <= scale;
      scale_qq   <= scale_q;
      scale_qqq  <= scale_qq;
      if (scale_qqq) begin
        noise_var <= sat_noise(scale_product);
      end else if (start_load && !noise_known) begin
        noise_var <= start_value;
      end
    end
  end

  // Differences, squares and their sum, which start clears
  always_ff @(posedge clk) begin
    if (start) begin
      sum <= '0;
    end else begin
      if (in_valid && window.residual) begin
        diff_re <= sat_residual(in_data.re, echo_re);
        diff_im <= sat_residual(in_data.im, echo_im);
      end else if (in_valid) begin
        if (!first_seen) begin
          first <= in_data;
        end else begin
          diff_re <= sat_diff(in_data.re, first.re);
          diff_im <= sat_diff(in_data.im, first.im);
        end
      end
      if (diff_valid) begin
        sq_re <= (2 * DIFF_W)'(diff_re * diff_re);
        sq_im <= (2 * DIFF_W)'(diff_im * diff_im);
      end
      if (sq_valid) begin
        sq <= (2 * DIFF_W + 1)'(sq_re) + (2 * DIFF_W + 1)'(sq_im);
      end
      if (pair_valid) begin
        sum <= sum + NOISE_SUM_W'(sq);
      end
      // Scale over four cycles: the shifted terms, their sum, a cycle that
      // keeps the noise variance inside the drain delay of the SNR unit, and
      // the limit
      if (scale) begin
        scale_upper <= scale_high;
        scale_lower <= scale_low;
      end
      if (scale_q) begin
        scale_product <= SCALED_W'((scale_upper + PROD_W'(scale_lower)) >> 16);
      end
    end
  end

  // Until the first estimate a step without a window takes the start value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_known <= 1'b0;
    end else if (history_clear) begin
      noise_known <= 1'b0;
    end else if (scale_qq) begin
      noise_known <= 1'b1;
    end
  end

  // ==========================================================================
  // Projection of the residual on the header sequence of each tap
  // ==========================================================================
  // The error that body data leaves in a tap lies along that tap's header
  // sequence, so its share of the energy is removed: with c the residual
  // summed with the header signs of one tap, sum |c|^2 / W leaves the sum.
  assign proj_on = window.residual && (tap_count != '0) &&
                   (tap_count <= CAND_CNT_W'(PROJ_TAPS));
  assign proj_last = 6'(2 * tap_count - 1);

  always_ff @(posedge clk) begin
    if (start) begin
      for (int t = 0; t < PROJ_TAPS; t++) begin
        proj_re[t] <= '0;
        proj_im[t] <= '0;
      end
    end else if (diff_valid && window.residual) begin
      for (int t = 0; t < PROJ_TAPS; t++) begin
        proj_re[t] <= proj_sign[t] ? proj_re[t] - PROJ_W'(diff_re) : proj_re[t] + PROJ_W'(diff_re);
        proj_im[t] <= proj_sign[t] ? proj_im[t] - PROJ_W'(diff_im) : proj_im[t] + PROJ_W'(diff_im);
      end
    end
  end

  // Each square from three partial products of 10-bit halves on one
  // multiplier. The magnitude is registered ahead of the multiplier, so the
  // part and its product follow a cycle later.
  assign proj_value = proj_step[0] ? proj_im[proj_step[3:1]] : proj_re[proj_step[3:1]];
  assign proj_mag   = proj_value[PROJ_W-1] ? PROJ_W'(-proj_value) : PROJ_W'(proj_value);

  always_comb begin
    case (proj_part_q)
      2'd0:    begin proj_a = proj_mag_q[PROJ_W-1:PROJ_HALF]; proj_b = proj_mag_q[PROJ_W-1:PROJ_HALF]; end
      2'd1:    begin proj_a = proj_mag_q[PROJ_W-1:PROJ_HALF]; proj_b = proj_mag_q[PROJ_HALF-1:0]; end
      default: begin proj_a = proj_mag_q[PROJ_HALF-1:0];      proj_b = proj_mag_q[PROJ_HALF-1:0]; end
    endcase
  end

  always_comb begin
    case (window.pairs)
      9'd128:  proj_scaled = proj_power >> 7;
      9'd64:   proj_scaled = proj_power >> 6;
      default: proj_scaled = proj_power >> 5;
    endcase
    sum_final = sum;
    if (proj_on) begin
      sum_final = (POWER_W'(sum) > proj_scaled) ? NOISE_SUM_W'(POWER_W'(sum) - proj_scaled) : '0;
    end
  end


  // The energy after the projection is registered once the pass is idle,
  // so the scale products start from a flop
  always_ff @(posedge clk) begin
    sum_final_q <= sum_final;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proj_run           <= 1'b0;
      proj_done          <= 1'b0;
      proj_step          <= '0;
      proj_part          <= '0;
      proj_part_q        <= '0;
      proj_part_qq       <= '0;
      proj_run_q         <= 1'b0;
      proj_product_valid <= 1'b0;
    end else if (start) begin
      proj_run           <= 1'b0;
      proj_done          <= 1'b0;
      proj_step          <= '0;
      proj_part          <= '0;
      proj_run_q         <= 1'b0;
      proj_product_valid <= 1'b0;
    end else begin
      if (proj_on && !proj_run && !proj_done && !diff_valid && !sq_valid && !pair_valid &&
          (returned == (NOISE_PAIR_W + 1)'(window.pairs))) begin
        proj_run  <= 1'b1;
        proj_step <= '0;
        proj_part <= '0;
      end else if (proj_run) begin
        if (proj_part == 2'd2) begin
          proj_part <= '0;
          proj_step <= proj_step + 1'b1;
          if (proj_step == proj_last) begin
            proj_run  <= 1'b0;
            proj_done <= 1'b1;
          end
        end else begin
          proj_part <= proj_part + 1'b1;
        end
      end
      proj_run_q         <= proj_run;
      proj_part_q        <= proj_part;
      proj_product_valid <= proj_run_q;
      proj_part_qq       <= proj_part_q;
    end
  end

  // Squares and their sum, which start clears
  always_ff @(posedge clk) begin
    if (start) begin
      proj_power <= '0;
    end else begin
      proj_mag_q   <= proj_mag;
      proj_product <= proj_a * proj_b;
      if (proj_product_valid) begin
        case (proj_part_qq)
          2'd0:    proj_power <= proj_power + (POWER_W'(proj_product) << (2 * PROJ_HALF));
          2'd1:    proj_power <= proj_power + (POWER_W'(proj_product) << (PROJ_HALF + 1));
          default: proj_power <= proj_power + POWER_W'(proj_product);
        endcase
      end
    end
  end

endmodule
