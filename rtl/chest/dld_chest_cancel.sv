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
    output logic                           acorr_rd_en,
    output lag_t                           acorr_rd_addr,
    input  logic signed   [   ACORR_W-1:0] acorr_rd_data,
    input  logic                           ext_rd_en,
    input  logic          [CAND_IDX_W-1:0] ext_rd_addr,
    output cand_t                          cand_rd_data,
    output logic          [CAND_CNT_W-1:0] cand_count,
    output logic          [CAND_CNT_W-1:0] pick_count,
    output logic          [  CAND_MAX-1:0] cand_picked,
    output logic                           overflow,
    output logic                           done,
    output logic                           busy
);

  typedef enum logic [3:0] {
    CN_IDLE,
    CN_MEAN,
    CN_MEAN_SUM,
    CN_THRESH,
    CN_LIMIT,
    CN_SCAN,
    CN_SWEEP,
    CN_COEF,
    CN_COEF_SCALE
  } cancel_state_e;

  localparam int unsigned MEAN_W = SUM_W + 12 - 20;
  localparam int unsigned PART_W = COEF_W + 7;

  cancel_state_e                  state;
  lag_t                           length;
  logic          [     THR_W-1:0] thresh;
  logic          [    MEAN_W-1:0] mean;
  logic          [     THR_W-1:0] thresh_raised;

  // Scan pipeline
  lag_t                           scan_addr;
  logic                           scan_issued;
  logic                           scan_valid_s1;
  lag_t                           scan_lag_s1;
  logic          [     MAG_W-1:0] scan_mag_s1;
  logic                           scan_valid_s2;
  lag_t                           scan_lag_s2;
  logic          [     MAG_W-1:0] scan_mag_s2;
  corr_t                          scan_data_s2;
  logic                           scan_hit_s2;
  logic                           scan_over_s2;

  // Sweep pipeline
  logic          [CAND_CNT_W-1:0] sweep_addr;
  logic                           sweep_issue;
  logic                           sweep_valid_s1;
  logic                           sweep_valid_s2;
  logic                           sweep_valid_s3;
  logic          [CAND_IDX_W-1:0] sweep_idx_s1;
  logic          [CAND_IDX_W-1:0] sweep_idx_s2;
  logic          [CAND_IDX_W-1:0] sweep_idx_s3;
  cand_t                          sweep_cand_s2;
  cand_t                          sweep_cand_s3;
  logic signed   [    PART_W-1:0] part_hi_re_s3;
  logic signed   [    PART_W-1:0] part_hi_im_s3;
  logic signed   [    PART_W-1:0] part_lo_re_s3;
  logic signed   [    PART_W-1:0] part_lo_im_s3;
  logic signed   [    PART_W+1:0] part_lo_re_s2;
  logic signed   [    PART_W+1:0] part_lo_im_s2;
  logic          [           7:0] factor;
  logic          [          11:0] mean_recip;
  logic          [     SUM_W+5:0] mean_part_lo;
  logic          [     SUM_W+5:0] mean_part_hi;
  logic          [     THR_W+3:0] thresh_part_lo;
  logic          [     THR_W+3:0] thresh_part_hi;
  logic          [     THR_W+7:0] thresh_sum;
  logic signed   [    RES_W+12:0] coef_product_re;
  logic signed   [    RES_W+12:0] coef_product_im;
  logic                           apply_s2;
  logic                           apply_s3;
  res_t                           sweep_res_s3;
  logic                           sweep_valid_s4;
  logic          [CAND_IDX_W-1:0] sweep_idx_s4;
  lag_t                           sweep_lag_s4;
  logic                           apply_s4;
  res_t                           sweep_res_s4;
  logic          [     MAG_W-1:0] sweep_mag_s4;
  logic                           sweep_drained;

  // Strongest unpicked candidate of a sweep
  logic                           best_found;
  logic          [CAND_IDX_W-1:0] best_idx;
  logic          [     MAG_W-1:0] best_mag;
  res_t                           best_res;
  lag_t                           best_lag;
  logic                           pick_valid;
  logic          [CAND_IDX_W-1:0] pick_idx;
  lag_t                           pick_lag;
  coef_t                          pick_coef;

  // Candidate RAM ports
  logic                           cand_wr_en;
  logic          [CAND_IDX_W-1:0] cand_wr_addr;
  cand_t                          cand_wr_data;
  logic                           cand_rd_en;
  logic          [CAND_IDX_W-1:0] cand_rd_addr;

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

  function automatic logic signed [RES_W+12:0] product(input logic signed [RES_W-1:0] res,
                                                       input logic [10:0] recip);
    return RES_W'(res) * $signed({1'b0, recip});
  endfunction

  function automatic logic signed [COEF_W-1:0] scale(input logic signed [RES_W+12:0] value);
    logic signed [RES_W+12:0] scaled;
    scaled = (value + (RES_W + 13)'(32768)) >>> 16;
    if (scaled > (RES_W + 13)'((1 << (COEF_W - 1)) - 1)) begin
      return COEF_W'((1 << (COEF_W - 1)) - 1);
    end else if (scaled < -(RES_W + 13)'((1 << (COEF_W - 1)) - 1)) begin
      return -COEF_W'((1 << (COEF_W - 1)) - 1);
    end
    return scaled[COEF_W-1:0];
  endfunction

  assign thresh_raised = thresh[THR_W-1] ? thresh : {thresh[THR_W-2:0], 1'b0};
  assign busy = (state != CN_IDLE);
  assign mean_recip = recip_mean(hdr_mode);
  assign thresh_sum = ((THR_W + 8)'(thresh_part_hi) << 4) + (THR_W + 8)'(thresh_part_lo);

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= CN_IDLE;
      length          <= '0;
      mean            <= '0;
      thresh          <= '0;
      mean_part_lo    <= '0;
      mean_part_hi    <= '0;
      thresh_part_lo  <= '0;
      thresh_part_hi  <= '0;
      coef_product_re <= '0;
      coef_product_im <= '0;
      factor          <= '0;
      scan_addr       <= '0;
      scan_issued     <= 1'b0;
      cand_count      <= '0;
      cand_picked     <= '0;
      pick_count      <= '0;
      sweep_addr      <= '0;
      pick_valid      <= 1'b0;
      pick_idx        <= '0;
      pick_lag        <= '0;
      pick_coef       <= '0;
      overflow        <= 1'b0;
      done            <= 1'b0;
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
              length      <= hdr_len(hdr_mode);
              factor      <= thresh_factor;
              cand_count  <= '0;
              cand_picked <= '0;
              pick_count  <= '0;
              pick_valid  <= 1'b0;
            end
          end

          // Threshold from the mean magnitude
          CN_MEAN: begin
            mean_part_lo <= (SUM_W + 6)'(mag_sum) * (SUM_W + 6)'(mean_recip[5:0]);
            mean_part_hi <= (SUM_W + 6)'(mag_sum) * (SUM_W + 6)'(mean_recip[11:6]);
            state        <= CN_MEAN_SUM;
          end

          CN_MEAN_SUM: begin
            mean  <= MEAN_W'((((SUM_W + 12)'(mean_part_hi) << 6) + (SUM_W + 12)'(mean_part_lo)) >> 20);
            state <= CN_THRESH;
          end

          CN_THRESH: begin
            thresh_part_lo <= (THR_W + 4)'(mean) * (THR_W + 4)'(factor[3:0]);
            thresh_part_hi <= (THR_W + 4)'(mean) * (THR_W + 4)'(factor[7:4]);
            state          <= CN_LIMIT;
          end

          CN_LIMIT: begin
            thresh      <= (thresh_sum >> 4) == '0 ? THR_W'(1) : THR_W'(thresh_sum >> 4);
            scan_addr   <= '0;
            scan_issued <= 1'b0;
            state       <= CN_SCAN;
          end

          // Candidate scan, restarted with a doubled threshold on overflow
          CN_SCAN: begin
            if (scan_over_s2) begin
              thresh      <= thresh_raised;
              overflow    <= 1'b1;
              cand_count  <= '0;
              scan_addr   <= '0;
              scan_issued <= 1'b0;
            end else begin
              if (scan_hit_s2) begin
                cand_count <= cand_count + 1'b1;
              end
              if (scan_issued && !scan_valid_s1 && !scan_valid_s2) begin
                state      <= CN_SWEEP;
                sweep_addr <= '0;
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
                cand_picked[best_idx] <= 1'b1;
                pick_count            <= pick_count + 1'b1;
                pick_idx              <= best_idx;
                state                 <= CN_COEF;
              end else begin
                state <= CN_IDLE;
                done  <= 1'b1;
              end
            end
          end

          CN_COEF: begin
            coef_product_re <= product(best_res.re, recip_tap(hdr_mode));
            coef_product_im <= product(best_res.im, recip_tap(hdr_mode));
            state           <= CN_COEF_SCALE;
          end

          CN_COEF_SCALE: begin
            pick_valid <= 1'b1;
            pick_coef  <= '{re: scale(coef_product_re), im: scale(coef_product_im)};
            pick_lag   <= best_lag;
            sweep_addr <= '0;
            state      <= CN_SWEEP;
          end

          default: state <= CN_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Scan pipeline
  // ==========================================================================
  assign corr_rd_en   = (state == CN_SCAN) && !scan_issued && !scan_over_s2;
  assign corr_rd_addr = scan_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1 <= 1'b0;
      scan_lag_s1   <= '0;
      scan_valid_s2 <= 1'b0;
    end else begin
      scan_valid_s1 <= corr_rd_en && !flush;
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

  assign scan_mag_s1 = magnitude(RES_W'(corr_rd_data.re), RES_W'(corr_rd_data.im));
  assign scan_hit_s2  = scan_valid_s2 && (MAG_W'(scan_mag_s2) >= MAG_W'(thresh)) &&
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found <= 1'b0;
      best_idx   <= '0;
      best_mag   <= '0;
      best_res   <= '0;
      best_lag   <= '0;
    end else if (state != CN_SWEEP) begin
      best_found <= 1'b0;
      best_mag   <= '0;
    end else if (sweep_valid_s4 && !cand_picked[sweep_idx_s4] &&
                 (sweep_mag_s4 >= MAG_W'(thresh)) &&
                 (!best_found || (sweep_mag_s4 > best_mag))) begin
      best_found <= 1'b1;
      best_idx   <= sweep_idx_s4;
      best_mag   <= sweep_mag_s4;
      best_res   <= sweep_res_s4;
      best_lag   <= sweep_lag_s4;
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
