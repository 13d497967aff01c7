// ============================================================================
// dld_chest_cancel.sv : threshold, candidate list and ghost cancellation
// ============================================================================

module dld_chest_cancel
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           flush,
    input  dld_hdr_mode_e                  hdr_mode,
    input  logic          [     SUM_W-1:0] mag_sum,
    input  logic          [           7:0] thresh_factor,
    output logic                           corr_rd_en,
    output lag_t                           corr_rd_addr,
    input  corr_t                          corr_rd_data,
    output logic                           corr_wr_en,
    output lag_t                           corr_wr_addr,
    output corr_t                          corr_wr_data,
    output logic                           acorr_rd_en,
    output lag_t                           acorr_rd_addr,
    input  logic signed   [   ACORR_W-1:0] acorr_rd_data,
    input  logic                           ext_rd_en,
    input  logic          [CAND_IDX_W-1:0] ext_rd_addr,
    output lag_t                           ext_rd_lag,
    input  logic                           norm_load,
    output coef_t                          norm_coef,
    output logic          [CAND_CNT_W-1:0] cand_count,
    output logic          [CAND_CNT_W-1:0] pick_count,
    output logic          [  CAND_MAX-1:0] cand_picked,
    output logic                           overflow,
    output logic                           done,
    output logic                           busy
);

  typedef enum logic [4:0] {
    CN_IDLE,
    CN_MEAN,
    CN_MEAN_FOLD,
    CN_MEAN_CARRY,
    CN_THRESH,
    CN_THRESH_SUM,
    CN_LIMIT,
    CN_FLOOR,
    CN_SUMS,
    CN_GRP_LOAD,
    CN_GRP_NEXT,
    CN_GRP_TAKE,
    CN_GRP_SUM,
    CN_GRP_MEAN,
    CN_GRP_SET,
    CN_SCAN,
    CN_SWEEP,
    CN_COEF,
    CN_COEF_SUM,
    CN_COEF_FOLD,
    CN_COEF_SCALE
  } cancel_state_e;

  localparam int unsigned MEAN_W = SUM_W + 12 - 20;
  localparam int unsigned PART_W = COEF_W + 7;

  localparam int unsigned SUM_HALF = SUM_W / 2;
  localparam int unsigned MEAN_BITS = 12;
  localparam int unsigned MEAN_HALF_W = SUM_HALF + 13;
  localparam int unsigned MEAN_FOLD_W = MEAN_HALF_W - SUM_HALF;
  localparam int unsigned MEAN_HALF = MEAN_W / 2;
  localparam int unsigned THR_PROD_W = MEAN_HALF + 4;
  localparam int unsigned THR_HALF_W = THR_PROD_W + 5;
  localparam int unsigned THR_FULL_W = THR_W + 2;
  localparam int unsigned NORM_PROD_W = RES_W + 13;

  cancel_state_e                   state;
  lag_t                            length;
  logic          [      THR_W-1:0] thresh;
  logic          [     MEAN_W-1:0] mean;
  logic          [      THR_W-1:0] thresh_raised;

  // Local threshold of the group being scanned: the sums of the group
  // before it, of the group and of the group after it
  logic          [  GRP_IDX_W-1:0] grp_idx;
  logic          [  GRP_IDX_W-1:0] grp_last;
  logic                            grp_pass;
  logic                            grp_loading;
  logic                            grp_has_next;
  logic          [GSUM_KEEP_W-1:0] grp_before;
  logic          [GSUM_KEEP_W-1:0] grp_mid;
  logic          [GSUM_KEEP_W-1:0] grp_after;
  logic          [GSUM_KEEP_W-1:0] grp_rd_sum;
  logic          [  GSUM_KEEP_W:0] grp_level;
  logic                            grp_rd_en;
  logic          [      THR_W-1:0] scan_thresh;

  // Group sums, formed by a pass over the lags before the first scan
  logic          [     GSUM_W-1:0] gsum_acc;
  logic          [     GSUM_W-1:0] gsum_total;
  logic          [      MAG_W-1:0] gsum_part;
  logic                            gsum_wr;
  logic          [GSUM_KEEP_W-1:0] gsum_wr_data;
  logic          [  GRP_IDX_W-1:0] gsum_wr_group;
  logic          [  GRP_IDX_W-1:0] scan_group_s2;
  logic                            scan_group_end_s2;

  // Scan pipeline
  lag_t                            scan_addr;
  logic                            scan_rd_en;
  logic                            scan_hold;
  logic                            scan_issued;
  logic                            scan_valid_s1;
  lag_t                            scan_lag_s1;
  logic          [      MAG_W-1:0] scan_mag_s1;
  logic                            scan_valid_s2;
  lag_t                            scan_lag_s2;
  logic          [      MAG_W-1:0] scan_mag_s2;
  corr_t                           scan_data_s2;
  logic                            scan_hit_s2;
  logic                            scan_over_s2;

  // Sweep pipeline
  logic          [ CAND_CNT_W-1:0] sweep_addr;
  logic                            sweep_issue;
  logic                            sweep_valid_s1;
  logic                            sweep_valid_s2;
  logic                            sweep_valid_s3;
  logic          [ CAND_IDX_W-1:0] sweep_idx_s1;
  logic          [ CAND_IDX_W-1:0] sweep_idx_s2;
  logic          [ CAND_IDX_W-1:0] sweep_idx_s3;
  cand_t                           sweep_cand_s2;
  cand_t                           sweep_cand_s3;
  logic signed   [     PART_W-1:0] part_hi_re_s3;
  logic signed   [     PART_W-1:0] part_hi_im_s3;
  logic signed   [     PART_W-1:0] part_lo_re_s3;
  logic signed   [     PART_W-1:0] part_lo_im_s3;
  logic signed   [     PART_W+1:0] part_lo_re_s2;
  logic signed   [     PART_W+1:0] part_lo_im_s2;
  logic          [            7:0] factor;
  logic          [  MEAN_BITS-1:0] mean_bits;
  logic          [            3:0] mean_step;
  logic          [   SUM_HALF-1:0] mean_op        [2];
  logic          [   SUM_HALF-1:0] mean_hi        [2];
  logic          [  MEAN_BITS-1:0] mean_lo        [2];
  logic          [     SUM_HALF:0] mean_step_sum  [2];
  logic          [MEAN_HALF_W-1:0] mean_half      [2];
  logic          [  MEAN_FOLD_W:0] mean_fold;
  logic          [ THR_PROD_W-1:0] thresh_prod    [2] [2];
  logic          [ THR_HALF_W-1:0] thresh_half    [2];
  logic          [ THR_FULL_W-1:0] thresh_full;
  logic          [           10:0] norm_recip;
  logic signed   [NORM_PROD_W-1:0] norm_product_re;
  logic signed   [NORM_PROD_W-1:0] norm_product_im;
  logic                            apply_s2;
  logic                            apply_s3;
  res_t                            sweep_res_s3;
  logic                            sweep_valid_s4;
  logic          [ CAND_IDX_W-1:0] sweep_idx_s4;
  lag_t                            sweep_lag_s4;
  logic                            apply_s4;
  res_t                            sweep_res_s4;
  logic          [      MAG_W-1:0] sweep_mag_s4;
  logic                            sweep_drained;

  // Strongest unpicked candidate of a sweep
  logic                            best_found;
  logic                            best_take;
  logic          [ CAND_IDX_W-1:0] best_idx;
  logic          [      MAG_W-1:0] best_mag;
  res_t                            best_res;
  lag_t                            best_lag;
  logic                            pick_valid;
  logic          [ CAND_IDX_W-1:0] pick_idx;
  lag_t                            pick_lag;
  coef_t                           pick_coef;

  // Candidate RAM ports
  cand_t                           cand_rd_data;
  logic                            cand_wr_en;
  logic          [ CAND_IDX_W-1:0] cand_wr_addr;
  cand_t                           cand_wr_data;
  logic                            cand_rd_en;
  logic          [ CAND_IDX_W-1:0] cand_rd_addr;

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [RES_W-1:0] re,
                                                 input logic signed [RES_W-1:0] im);
    logic [RES_W-1:0] abs_re;
    logic [RES_W-1:0] abs_im;
    abs_re = re[RES_W-1] ? RES_W'(-re) : RES_W'(re);
    abs_im = im[RES_W-1] ? RES_W'(-im) : RES_W'(im);
    return MAG_W'(abs_re) + MAG_W'(abs_im);
  endfunction

  function automatic logic signed [RES_W-1:0] sat_res(input logic signed [RES_W+2:0] value);
    if (value > (RES_W + 3)'(signed'({1'b0, {(RES_W - 1) {1'b1}}}))) begin
      return {1'b0, {(RES_W - 1) {1'b1}}};
    end else if (value < -(RES_W + 3)'(signed'({1'b0, {(RES_W - 1) {1'b1}}}))) begin
      return {1'b1, {(RES_W - 2) {1'b0}}, 1'b1};
    end
    return value[RES_W-1:0];
  endfunction

  // norm(x): x RT rounded at 2^16 and clamped
  function automatic logic signed [COEF_W-1:0] norm_scale(
      input logic signed [NORM_PROD_W-1:0] value);
    logic signed [NORM_PROD_W-1:0] scaled;
    scaled = (value + NORM_PROD_W'(32768)) >>> 16;
    if (scaled > NORM_PROD_W'((1 << (COEF_W - 1)) - 1)) begin
      return COEF_W'((1 << (COEF_W - 1)) - 1);
    end else if (scaled < -NORM_PROD_W'((1 << (COEF_W - 1)) - 1)) begin
      return -COEF_W'((1 << (COEF_W - 1)) - 1);
    end
    return scaled[COEF_W-1:0];
  endfunction

  assign thresh_raised = thresh[THR_W-1] ? thresh : {thresh[THR_W-2:0], 1'b0};
  assign busy = (state != CN_IDLE);

  // Partial sum of the serial mean product and the product itself
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      mean_step_sum[d] = (SUM_HALF + 1)'(mean_hi[d]) +
                         (mean_bits[0] ? (SUM_HALF + 1)'(mean_op[d]) : '0);
      mean_half[d] = MEAN_HALF_W'({mean_hi[d], mean_lo[d]});
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= CN_IDLE;
      length      <= '0;
      mean        <= '0;
      mean_step   <= '0;
      thresh      <= '0;
      factor      <= '0;
      grp_idx     <= '0;
      grp_last    <= '0;
      grp_pass    <= 1'b0;
      grp_loading <= 1'b0;
      grp_has_next <= 1'b0;
      grp_before  <= '0;
      grp_mid     <= '0;
      grp_after   <= '0;
      grp_level   <= '0;
      scan_thresh <= '0;
      scan_addr   <= '0;
      scan_issued <= 1'b0;
      cand_count  <= '0;
      pick_count  <= '0;
      sweep_addr  <= '0;
      pick_valid  <= 1'b0;
      pick_idx    <= '0;
      pick_lag    <= '0;
      pick_coef   <= '0;
      overflow    <= 1'b0;
      done        <= 1'b0;
    end else begin
      overflow <= 1'b0;
      done     <= 1'b0;
      if (flush) begin
        state <= CN_IDLE;
      end else begin
        case (state)
          CN_IDLE: begin
            if (start) begin
              state       <= CN_MEAN;
              mean_step   <= '0;
              length      <= hdr_len(hdr_mode);
              grp_last    <= GRP_IDX_W'(hdr_len(hdr_mode) >> GRP_LAGS_W) - 1'b1;
              grp_pass    <= 1'b0;
              factor      <= thresh_factor;
              cand_count  <= '0;
              pick_count  <= '0;
              pick_valid  <= 1'b0;
            end
          end

          // Mean magnitude and threshold, see the product sequence below
          CN_MEAN: begin
            mean_step <= mean_step + 1'b1;
            if (mean_step == 4'(MEAN_BITS - 1)) begin
              state <= CN_MEAN_FOLD;
            end
          end

          CN_MEAN_FOLD: state <= CN_MEAN_CARRY;

          CN_MEAN_CARRY: begin
            mean <= MEAN_W'({
              mean_half[1][MEAN_HALF_W-1:MEAN_FOLD_W] +
                  (MEAN_HALF_W - MEAN_FOLD_W)'(mean_fold[MEAN_FOLD_W]),
              mean_fold[MEAN_FOLD_W-1:0]
            } >> (20 - SUM_HALF));
            state <= CN_THRESH;
          end

          CN_THRESH:     state <= CN_THRESH_SUM;
          CN_THRESH_SUM: state <= CN_LIMIT;
          CN_LIMIT:      state <= grp_pass ? CN_GRP_SET : CN_FLOOR;

          CN_FLOOR: begin
            thresh      <= (thresh_full == '0) ? THR_W'(1) : THR_W'(thresh_full);
            scan_addr   <= '0;
            scan_issued <= 1'b0;
            state       <= CN_SUMS;
          end

          // Group sums: one pass over the lags, which holds for a cycle at
          // each group's write, since a read in a write cycle is dropped
          CN_SUMS: begin
            if (scan_issued && !scan_valid_s1 && !scan_valid_s2 && !gsum_wr) begin
              scan_addr   <= '0;
              scan_issued <= 1'b0;
              state       <= CN_GRP_LOAD;
            end else if (!scan_issued && !gsum_wr) begin
              if (scan_addr == length - 1'b1) begin
                scan_issued <= 1'b1;
              end else begin
                scan_addr <= scan_addr + 1'b1;
              end
            end
          end

          // Local threshold of a group, from the sums of the group and its
          // neighbours read from the correlation RAM. A scan starts with
          // group 0, whose sum also stands for the missing group before it;
          // the last group's sum stands for the missing group after it.
          CN_GRP_LOAD: begin
            grp_idx     <= '0;
            grp_loading <= 1'b1;
            grp_pass    <= 1'b1;
            state       <= CN_GRP_NEXT;
          end

          CN_GRP_NEXT: begin
            if (grp_loading) begin
              grp_before <= grp_rd_sum;
              grp_mid    <= grp_rd_sum;
            end
            grp_loading  <= 1'b0;
            grp_has_next <= (grp_idx != grp_last);
            state        <= CN_GRP_TAKE;
          end

          CN_GRP_TAKE: begin
            grp_after <= grp_has_next ? grp_rd_sum : grp_mid;
            state     <= CN_GRP_SUM;
          end

          // grp_level takes the sum of the three in this cycle
          CN_GRP_SUM: state <= CN_GRP_MEAN;

          CN_GRP_MEAN: begin
            mean  <= MEAN_W'(grp_level);
            state <= CN_THRESH;
          end

          // The scan compares with the larger of the two thresholds
          CN_GRP_SET: begin
            scan_thresh <= (THR_W'(thresh_full) > thresh) ? THR_W'(thresh_full) : thresh;
            state       <= CN_SCAN;
          end

          // Candidate scan, restarted with a doubled threshold on overflow.
          // The scan holds at the first lag of each later group until the
          // lags before it have left the pipeline and the group's threshold
          // is formed.
          CN_SCAN: begin
            if (scan_over_s2) begin
              thresh      <= thresh_raised;
              overflow    <= 1'b1;
              cand_count  <= '0;
              scan_addr   <= '0;
              scan_issued <= 1'b0;
              state       <= CN_GRP_LOAD;
            end else begin
              if (scan_hit_s2) begin
                cand_count <= cand_count + 1'b1;
              end
              if (scan_issued && !scan_valid_s1 && !scan_valid_s2) begin
                state      <= CN_SWEEP;
                sweep_addr <= '0;
              end else if (scan_hold) begin
                if (!scan_valid_s1 && !scan_valid_s2) begin
                  grp_idx    <= grp_idx + 1'b1;
                  grp_before <= grp_mid;
                  grp_mid    <= grp_after;
                  state      <= CN_GRP_NEXT;
                end
              end else if (scan_addr == length - 1'b1) begin
                scan_issued <= 1'b1;
              end else begin
                scan_addr <= scan_addr + 1'b1;
              end
            end
          end

          // One pass over the list: cancel the last pick, find the next
          CN_SWEEP: begin
            if (sweep_issue) begin
              sweep_addr <= sweep_addr + 1'b1;
            end
            if (sweep_drained) begin
              if (best_found) begin
                pick_count <= pick_count + 1'b1;
                pick_idx   <= best_idx;
                state      <= CN_COEF;
              end else begin
                state <= CN_IDLE;
                done  <= 1'b1;
              end
            end
          end

          // Coefficient of the pick, see the product sequence below
          CN_COEF:      state <= CN_COEF_SUM;
          CN_COEF_SUM:  state <= CN_COEF_FOLD;
          CN_COEF_FOLD: state <= CN_COEF_SCALE;

          CN_COEF_SCALE: begin
            pick_valid <= 1'b1;
            pick_coef  <= norm_coef;
            pick_lag   <= best_lag;
            sweep_addr <= '0;
            state      <= CN_SWEEP;
          end

          default: state <= CN_IDLE;
        endcase
      end
      // Local mean of the group: the sums are kept in units of 64, so the
      // neighbours count half. It is formed in every cycle from registers
      // alone, so that no adder of the mean register is shared with it.
      grp_level <= (GSUM_KEEP_W + 1)'(grp_before >> 1) + (GSUM_KEEP_W + 1)'(grp_after >> 1) +
          (GSUM_KEEP_W + 1)'(grp_mid);
    end
  end

  // ==========================================================================
  // Product sequence
  // ==========================================================================
  // Each product is formed from halves of both operands and summed over the
  // following states. The last carry between the halves is added in a
  // state of its own, so that no state holds a carry chain much longer than
  // 24 bits.
  always_ff @(posedge clk) begin
    case (state)
      // The tap scale loads under two conditions, one copy for each
      // component, so that synthesis keeps the copies apart and each drives
      // only its own products.
      CN_IDLE: begin
        mean_bits <= recip_mean(hdr_mode);
        for (int d = 0; d < 2; d++) begin
          mean_op[d] <= mag_sum[d*SUM_HALF+:SUM_HALF];
          mean_hi[d] <= '0;
          mean_lo[d] <= '0;
        end
      end

      // Mean magnitude: each half of the sum times the mean scale, one bit
      // of the scale per cycle from the lowest, with the product shifted
      // right so that the carry chain stays at 18 bits. The step needs the
      // mean only once, so the 12 cycles cost nothing.
      CN_MEAN: begin
        mean_bits <= mean_bits >> 1;
        for (int d = 0; d < 2; d++) begin
          mean_hi[d] <= mean_step_sum[d][SUM_HALF:1];
          mean_lo[d] <= {mean_step_sum[d][0], mean_lo[d][MEAN_BITS-1:1]};
        end
      end

      // The sum is mean_half[0] + 2^17 mean_half[1]
      CN_MEAN_FOLD: begin
        mean_fold <= (MEAN_FOLD_W + 1)'(mean_half[0] >> SUM_HALF) +
            (MEAN_FOLD_W + 1)'(mean_half[1][MEAN_FOLD_W-1:0]);
      end

      // Threshold, halves of the mean and of the factor
      CN_THRESH: begin
        for (int d = 0; d < 2; d++) begin
          for (int f = 0; f < 2; f++) begin
            thresh_prod[d][f] <= THR_PROD_W'(mean[d*MEAN_HALF+:MEAN_HALF]) *
                THR_PROD_W'(factor[f*4+:4]);
          end
        end
      end

      CN_THRESH_SUM: begin
        for (int d = 0; d < 2; d++) begin
          thresh_half[d] <= THR_HALF_W'(thresh_prod[d][0]) + (THR_HALF_W'(thresh_prod[d][1]) << 4);
        end
      end

      CN_LIMIT: begin
        thresh_full <= THR_FULL_W'({
          (THR_HALF_W + 1)'(thresh_half[0] >> MEAN_HALF) + (THR_HALF_W + 1)'(thresh_half[1]),
          thresh_half[0][MEAN_HALF-1:0]
        } >> 4);
      end

      default: ;
    endcase
  end

  // Picked flags, cleared by every start ahead of any read
  always_ff @(posedge clk) begin
    if (!flush && (state == CN_IDLE) && start) begin
      cand_picked <= '0;
    end else if (!flush && sweep_drained && best_found) begin
      cand_picked[best_idx] <= 1'b1;
    end
  end

  // ==========================================================================
  // Coefficient
  // ==========================================================================
  // norm() of the best residual in two stages, the product and then its
  // rounding and limit. A pick reads it in CN_COEF_SCALE. Once the
  // cancellation is done, the tracker loads each picked residual into
  // best_res and reads the coefficient two cycles later.
  always_ff @(posedge clk) begin
    norm_recip      <= recip_tap(hdr_mode);
    norm_product_re <= RES_W'(best_res.re) * $signed({1'b0, norm_recip});
    norm_product_im <= RES_W'(best_res.im) * $signed({1'b0, norm_recip});
    norm_coef       <= '{re: norm_scale(norm_product_re), im: norm_scale(norm_product_im)};
  end

  // ==========================================================================
  // Scan pipeline
  // ==========================================================================
  // A group sum is read for the first group of a scan and for the group
  // after the one whose threshold is formed, when there is one
  assign scan_hold    = (scan_addr[LAG_W-1:GRP_LAGS_W] != grp_idx) &&
                        (scan_addr[LAG_W-1:GRP_LAGS_W] <= grp_last);
  assign scan_rd_en   = ((state == CN_SCAN) && !scan_issued && !scan_over_s2 && !scan_hold) ||
                        ((state == CN_SUMS) && !scan_issued && !gsum_wr);
  assign grp_rd_en    = (state == CN_GRP_LOAD) || ((state == CN_GRP_NEXT) && (grp_idx != grp_last));
  assign corr_rd_en   = scan_rd_en || grp_rd_en;
  assign corr_rd_addr = !grp_rd_en ? scan_addr :
                        (state == CN_GRP_LOAD) ? lag_t'(GSUM_BASE) :
                                                 lag_t'(GSUM_BASE) + lag_t'(grp_idx) + 1'b1;
  assign grp_rd_sum   = GSUM_KEEP_W'(corr_rd_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1 <= 1'b0;
      scan_lag_s1   <= '0;
      scan_valid_s2 <= 1'b0;
    end else begin
      scan_valid_s1 <= scan_rd_en && !flush;
      scan_lag_s1   <= scan_addr;
      scan_valid_s2 <= scan_valid_s1 && !flush && !scan_over_s2;
    end
  end

  // Stage 2: magnitude registered ahead of the compare
  always_ff @(posedge clk) begin
    if (scan_valid_s1) begin
      scan_lag_s2  <= scan_lag_s1;
      scan_mag_s2  <= scan_mag_s1;
      scan_data_s2 <= corr_rd_data;
    end
  end

  // Group of each lag in the sum pass: the lags past the last whole group
  // join it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_group_s2     <= '0;
      scan_group_end_s2 <= 1'b0;
    end else if (scan_valid_s1) begin
      scan_group_s2     <= (scan_lag_s1[LAG_W-1:GRP_LAGS_W] > grp_last) ?
                           grp_last : scan_lag_s1[LAG_W-1:GRP_LAGS_W];
      scan_group_end_s2 <= (scan_lag_s1 == length - 1'b1) ||
                           ((scan_lag_s1[GRP_LAGS_W-1:0] == '1) &&
                            (scan_lag_s1[LAG_W-1:GRP_LAGS_W] < grp_last));
    end
  end

  // Each magnitude counts at most T, so that the paths of a dense group do
  // not raise its threshold over one another. A sum is written in units of
  // 64 in the cycle after the group's last lag.
  assign gsum_part  = (THR_W'(scan_mag_s2) >= thresh) ? MAG_W'(thresh) : scan_mag_s2;
  assign gsum_total = gsum_acc + GSUM_W'(gsum_part);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gsum_acc      <= '0;
      gsum_wr       <= 1'b0;
      gsum_wr_data  <= '0;
      gsum_wr_group <= '0;
    end else if (flush || (state != CN_SUMS)) begin
      gsum_acc <= '0;
      gsum_wr  <= 1'b0;
    end else begin
      gsum_wr <= scan_valid_s2 && scan_group_end_s2;
      if (scan_valid_s2) begin
        gsum_acc <= scan_group_end_s2 ? '0 : gsum_total;
      end
      if (scan_valid_s2 && scan_group_end_s2) begin
        gsum_wr_data  <= gsum_total[GSUM_W-1:GSUM_DROP];
        gsum_wr_group <= scan_group_s2;
      end
    end
  end

  assign corr_wr_en   = gsum_wr;
  assign corr_wr_addr = lag_t'(GSUM_BASE) + lag_t'(gsum_wr_group);
  assign corr_wr_data = corr_t'($bits(corr_t)'(gsum_wr_data));

  assign scan_mag_s1 = magnitude(RES_W'(corr_rd_data.re), RES_W'(corr_rd_data.im));
  assign scan_hit_s2  = scan_valid_s2 && (THR_W'(scan_mag_s2) >= scan_thresh) &&
                        (state == CN_SCAN);
  assign scan_over_s2 = scan_hit_s2 && (cand_count == CAND_CNT_W'(CAND_MAX));

  // ==========================================================================
  // Sweep pipeline
  // ==========================================================================
  assign sweep_issue = (state == CN_SWEEP) && (sweep_addr < cand_count);
  assign sweep_drained = (state == CN_SWEEP) && !sweep_issue && !sweep_valid_s1 &&
                         !sweep_valid_s2 && !sweep_valid_s3 && !sweep_valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_s1 <= 1'b0;
      sweep_valid_s2 <= 1'b0;
      sweep_valid_s3 <= 1'b0;
      sweep_valid_s4 <= 1'b0;
    end else begin
      sweep_valid_s1 <= sweep_issue && !flush;
      sweep_valid_s2 <= sweep_valid_s1 && !flush;
      sweep_valid_s3 <= sweep_valid_s2 && !flush;
      sweep_valid_s4 <= sweep_valid_s3 && !flush;
    end
  end

  // Stage 1: entry read, autocorrelation address
  always_ff @(posedge clk) begin
    sweep_idx_s1 <= sweep_addr[CAND_IDX_W-1:0];
  end

  assign acorr_rd_en = sweep_valid_s1;
  assign acorr_rd_addr = (cand_rd_data.lag >= pick_lag) ? cand_rd_data.lag - pick_lag :
                                                          pick_lag - cand_rd_data.lag;

  // Stage 2: autocorrelation times the picked coefficient
  always_ff @(posedge clk) begin
    if (sweep_valid_s1) begin
      sweep_idx_s2  <= sweep_idx_s1;
      sweep_cand_s2 <= cand_rd_data;
      apply_s2      <= pick_valid && (sweep_idx_s1 != pick_idx);
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_s2) begin
      sweep_idx_s3  <= sweep_idx_s2;
      sweep_cand_s3 <= sweep_cand_s2;
      apply_s3      <= apply_s2;
      part_hi_re_s3 <= pick_coef.re * $signed(acorr_rd_data[ACORR_W-1:6]);
      part_hi_im_s3 <= pick_coef.im * $signed(acorr_rd_data[ACORR_W-1:6]);
      part_lo_re_s3 <= PART_W'((part_lo_re_s2 + (PART_W + 2)'(4)) >>> 3);
      part_lo_im_s3 <= PART_W'((part_lo_im_s2 + (PART_W + 2)'(4)) >>> 3);
    end
  end

  // Stage 3: subtract and saturate
  // The product is split at bit 6 of the table value; the low part is
  // rounded alone, which gives the same result as rounding the whole product.
  assign part_lo_re_s2 = (PART_W + 2)'(pick_coef.re) * $signed({1'b0, acorr_rd_data[5:0]});
  assign part_lo_im_s2 = (PART_W + 2)'(pick_coef.im) * $signed({1'b0, acorr_rd_data[5:0]});

  assign sweep_res_s3.re = apply_s3 ? sat_res(
      (RES_W + 3)'(sweep_cand_s3.res.re) - ((RES_W + 3)'(part_hi_re_s3) <<< 3) -
      (RES_W + 3)'(part_lo_re_s3)
  ) : sweep_cand_s3.res.re;
  assign sweep_res_s3.im = apply_s3 ? sat_res(
      (RES_W + 3)'(sweep_cand_s3.res.im) - ((RES_W + 3)'(part_hi_im_s3) <<< 3) -
      (RES_W + 3)'(part_lo_im_s3)
  ) : sweep_cand_s3.res.im;
  // Stage 4: write back and compare
  always_ff @(posedge clk) begin
    if (sweep_valid_s3) begin
      sweep_idx_s4 <= sweep_idx_s3;
      sweep_lag_s4 <= sweep_cand_s3.lag;
      apply_s4     <= apply_s3;
      sweep_res_s4 <= sweep_res_s3;
    end
  end

  assign sweep_mag_s4 = magnitude(sweep_res_s4.re, sweep_res_s4.im);

  assign best_take = sweep_valid_s4 && !cand_picked[sweep_idx_s4] &&
                     (sweep_mag_s4 >= MAG_W'(thresh)) && (!best_found || (sweep_mag_s4 > best_mag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found <= 1'b0;
    end else if (state != CN_SWEEP) begin
      best_found <= 1'b0;
    end else if (best_take) begin
      best_found <= 1'b1;
    end
  end

  // The best candidate's fields are read only once best_found is set
  always_ff @(posedge clk) begin
    if (state != CN_SWEEP) begin
      best_mag <= '0;
      if (norm_load) begin
        best_res <= cand_rd_data.res;
      end
    end else if (best_take) begin
      best_idx <= sweep_idx_s4;
      best_mag <= sweep_mag_s4;
      best_res <= sweep_res_s4;
      best_lag <= sweep_lag_s4;
    end
  end

  // ==========================================================================
  // Candidate list
  // ==========================================================================
  always_comb begin
    cand_wr_en   = 1'b0;
    cand_wr_addr = '0;
    cand_wr_data = '0;
    if (scan_hit_s2 && !scan_over_s2) begin
      cand_wr_en       = 1'b1;
      cand_wr_addr     = cand_count[CAND_IDX_W-1:0];
      cand_wr_data.lag = scan_lag_s2;
      cand_wr_data.res = '{re: RES_W'(scan_data_s2.re), im: RES_W'(scan_data_s2.im)};
    end else if (sweep_valid_s4 && apply_s4) begin
      cand_wr_en       = 1'b1;
      cand_wr_addr     = sweep_idx_s4;
      cand_wr_data.lag = sweep_lag_s4;
      cand_wr_data.res = sweep_res_s4;
    end
  end

  assign ext_rd_lag   = cand_rd_data.lag;
  assign cand_rd_en   = sweep_issue || ext_rd_en;
  assign cand_rd_addr = sweep_issue ? sweep_addr[CAND_IDX_W-1:0] : ext_rd_addr;

  dld_ram_1r1w #(
      .WORDS(CAND_MAX),
      .WIDTH($bits(cand_t))
  ) u_cand_ram (
      .clk    (clk),
      .wr_en  (cand_wr_en),
      .wr_addr(cand_wr_addr),
      .wr_data(cand_wr_data),
      .rd_en  (cand_rd_en),
      .rd_addr(cand_rd_addr),
      .rd_data(cand_rd_data)
  );

endmodule
