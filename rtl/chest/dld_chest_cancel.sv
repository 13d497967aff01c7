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

  typedef enum logic [2:0] {
    CN_IDLE,
    CN_MEAN,
    CN_THRESH,
    CN_SCAN,
    CN_SWEEP,
    CN_COEF
  } cancel_state_e;

  localparam int unsigned MEAN_W = SUM_W + 12 - 20;
  localparam int unsigned PROD_W = COEF_W + ACORR_W;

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
  logic                           scan_hit_s1;
  logic                           scan_over_s1;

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
  logic signed   [    PROD_W-1:0] prod_re_s3;
  logic signed   [    PROD_W-1:0] prod_im_s3;
  logic                           apply_s2;
  logic                           apply_s3;
  res_t                           sweep_res_s3;
  logic          [     MAG_W-1:0] sweep_mag_s3;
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

  function automatic logic signed [COEF_W-1:0] normalize(input logic signed [RES_W-1:0] res,
                                                         input logic [10:0] recip);
    logic signed [RES_W+12:0] product;
    logic signed [RES_W+12:0] scaled;
    product = RES_W'(res) * $signed({1'b0, recip}) + (RES_W + 13)'(32768);
    scaled  = product >>> 16;
    if (scaled > (RES_W + 13)'((1 << (COEF_W - 1)) - 1)) begin
      return COEF_W'((1 << (COEF_W - 1)) - 1);
    end else if (scaled < -(RES_W + 13)'((1 << (COEF_W - 1)) - 1)) begin
      return -COEF_W'((1 << (COEF_W - 1)) - 1);
    end
    return scaled[COEF_W-1:0];
  endfunction

  assign thresh_raised = thresh[THR_W-1] ? thresh : {thresh[THR_W-2:0], 1'b0};
  assign busy          = (state != CN_IDLE);

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= CN_IDLE;
      length      <= '0;
      mean        <= '0;
      thresh      <= '0;
      scan_addr   <= '0;
      scan_issued <= 1'b0;
      cand_count  <= '0;
      cand_picked <= '0;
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
              length      <= hdr_len(hdr_mode);
              cand_count  <= '0;
              cand_picked <= '0;
              pick_count  <= '0;
              pick_valid  <= 1'b0;
            end
          end

          // Threshold from the mean magnitude
          CN_MEAN: begin
            mean  <= MEAN_W'(((SUM_W + 12)'(mag_sum) * (SUM_W + 12)'(recip_mean(hdr_mode))) >> 20);
            state <= CN_THRESH;
          end

          CN_THRESH: begin
            thresh      <= (((THR_W + 8)'(mean) * thresh_factor) >> 4) == '0 ? THR_W'(1) :
                           THR_W'(((THR_W + 8)'(mean) * thresh_factor) >> 4);
            scan_addr <= '0;
            scan_issued <= 1'b0;
            state <= CN_SCAN;
          end

          // Candidate scan, restarted with a doubled threshold on overflow
          CN_SCAN: begin
            if (scan_over_s1) begin
              thresh      <= thresh_raised;
              overflow    <= 1'b1;
              cand_count  <= '0;
              scan_addr   <= '0;
              scan_issued <= 1'b0;
            end else begin
              if (scan_hit_s1) begin
                cand_count <= cand_count + 1'b1;
              end
              if (scan_issued && !scan_valid_s1) begin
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
            pick_valid <= 1'b1;
            pick_coef <= '{
                re: normalize(best_res.re, recip_tap(hdr_mode)),
                im: normalize(best_res.im, recip_tap(hdr_mode))
            };
            pick_lag <= best_lag;
            sweep_addr <= '0;
            state <= CN_SWEEP;
          end

          default: state <= CN_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Scan pipeline
  // ==========================================================================
  assign corr_rd_en   = (state == CN_SCAN) && !scan_issued && !scan_over_s1;
  assign corr_rd_addr = scan_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1 <= 1'b0;
      scan_lag_s1   <= '0;
    end else begin
      scan_valid_s1 <= corr_rd_en && !flush;
      scan_lag_s1   <= scan_addr;
    end
  end

  assign scan_mag_s1 = magnitude(RES_W'(corr_rd_data.re), RES_W'(corr_rd_data.im));
  assign scan_hit_s1  = scan_valid_s1 && (MAG_W'(scan_mag_s1) >= MAG_W'(thresh)) &&
                        (state == CN_SCAN);
  assign scan_over_s1 = scan_hit_s1 && (cand_count == CAND_CNT_W'(CAND_MAX));

  // ==========================================================================
  // Sweep pipeline
  // ==========================================================================
  assign sweep_issue = (state == CN_SWEEP) && (sweep_addr < cand_count);
  assign sweep_drained = (state == CN_SWEEP) && !sweep_issue && !sweep_valid_s1 &&
                         !sweep_valid_s2 && !sweep_valid_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_s1 <= 1'b0;
      sweep_valid_s2 <= 1'b0;
      sweep_valid_s3 <= 1'b0;
    end else begin
      sweep_valid_s1 <= sweep_issue && !flush;
      sweep_valid_s2 <= sweep_valid_s1 && !flush;
      sweep_valid_s3 <= sweep_valid_s2 && !flush;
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
      prod_re_s3    <= pick_coef.re * acorr_rd_data;
      prod_im_s3    <= pick_coef.im * acorr_rd_data;
    end
  end

  // Stage 3: subtract, write back, compare
  assign sweep_res_s3.re = apply_s3 ? sat_res(
      (RES_W + 3)'(sweep_cand_s3.res.re) - (RES_W + 3)'((prod_re_s3 + PROD_W'(4)) >>> 3)
  ) : sweep_cand_s3.res.re;
  assign sweep_res_s3.im = apply_s3 ? sat_res(
      (RES_W + 3)'(sweep_cand_s3.res.im) - (RES_W + 3)'((prod_im_s3 + PROD_W'(4)) >>> 3)
  ) : sweep_cand_s3.res.im;
  assign sweep_mag_s3 = magnitude(sweep_res_s3.re, sweep_res_s3.im);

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
    end else if (sweep_valid_s3 && !cand_picked[sweep_idx_s3] &&
                 (sweep_mag_s3 >= MAG_W'(thresh)) &&
                 (!best_found || (sweep_mag_s3 > best_mag))) begin
      best_found <= 1'b1;
      best_idx   <= sweep_idx_s3;
      best_mag   <= sweep_mag_s3;
      best_res   <= sweep_res_s3;
      best_lag   <= sweep_cand_s3.lag;
    end
  end

  // ==========================================================================
  // Candidate list
  // ==========================================================================
  always_comb begin
    cand_wr_en   = 1'b0;
    cand_wr_addr = '0;
    cand_wr_data = '0;
    if (scan_hit_s1 && !scan_over_s1) begin
      cand_wr_en       = 1'b1;
      cand_wr_addr     = cand_count[CAND_IDX_W-1:0];
      cand_wr_data.lag = scan_lag_s1;
      cand_wr_data.res = '{re: RES_W'(corr_rd_data.re), im: RES_W'(corr_rd_data.im)};
    end else if (sweep_valid_s3 && apply_s3) begin
      cand_wr_en       = 1'b1;
      cand_wr_addr     = sweep_idx_s3;
      cand_wr_data.lag = sweep_cand_s3.lag;
      cand_wr_data.res = sweep_res_s3;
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
