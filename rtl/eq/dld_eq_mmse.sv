// ============================================================================
// dld_eq_mmse.sv : per-carrier MMSE weight and equalized symbol
// ============================================================================

module dld_eq_mmse
  import dld_pkg::*;
#(
    localparam int unsigned H_W      = 12,
    localparam int unsigned POW_W    = 2 * H_W,
    localparam int unsigned D_W      = POW_W + 1,
    localparam int unsigned LEAD_W   = $clog2(D_W),
    localparam int unsigned PROD_W   = XF_W + H_W + 1,
    localparam int unsigned SCALED_W = 18,
    localparam int unsigned RECIP_W  = 12,
    localparam int unsigned SHIFT_W  = 8
) (
    input logic clk,
    input logic rst_n,

    // Frame constants, and body times H in place of its conjugate
    input logic        [  POW_W-1:0] noise_mant,
    input logic        [ LEAD_W-1:0] noise_lead,
    input logic                      noise_zero,
    input logic signed [SHIFT_W-1:0] exp_offset,
    input logic                      mul_h,

    // Carrier in
    input logic                  in_valid,
    input dld_cplx16_t           in_body,
    input logic signed [H_W-1:0] in_h_re,
    input logic signed [H_W-1:0] in_h_im,

    // Equalized symbol out, and the same value saturated to 16 bits
    output logic        out_valid,
    output dld_sym_t    out_sym,
    output dld_cplx16_t out_wide,

    // Exact product sums of the body and channel
    output logic signed [PROD_W-1:0] out_cross_re,
    output logic signed [PROD_W-1:0] out_cross_im,

    // Denominator's leading one and reciprocal, for the single-carrier CSI
    output logic [ LEAD_W-1:0] out_denom_lead,
    output logic               out_recip_valid,
    output logic [RECIP_W-1:0] out_recip
);

  localparam int unsigned LATENCY = 14;
  localparam int signed LEFT_LIMIT = SCALED_W;
  localparam int signed RIGHT_LIMIT = PROD_W + 2;
  localparam int unsigned ROUND_BITS = 14;
  localparam int unsigned CSI_MAX = 2 ** CSI_W - 1;

  function automatic logic [LEAD_W-1:0] lead_one(input logic [POW_W-1:0] value);
    lead_one = '0;
    for (int i = 0; i < POW_W; i++) begin
      if (value[i]) begin
        lead_one = LEAD_W'(i);
      end
    end
  endfunction

  logic [LATENCY:1] valid_r;

  // ==========================================================================
  // Valid chain
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:1], in_valid};
    end
  end

  // ==========================================================================
  // Channel power
  // ==========================================================================
  logic [ POW_W-1:0] h_re_sq_r2;
  logic [ POW_W-1:0] h_im_sq_r2;
  logic [ POW_W-1:0] power_r3;
  logic [   D_W-1:0] denom_r4;
  logic [LEAD_W-1:0] power_lead_r4;
  logic              power_zero_r4;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      h_re_sq_r2 <= POW_W'(in_h_re * in_h_re);
      h_im_sq_r2 <= POW_W'(in_h_im * in_h_im);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[1]) begin
      power_r3 <= h_re_sq_r2 + h_im_sq_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[2]) begin
      denom_r4      <= D_W'(power_r3) + D_W'(noise_mant);
      power_lead_r4 <= lead_one(power_r3);
      power_zero_r4 <= (power_r3 == '0);
    end
  end

  // ==========================================================================
  // Body times conjugate channel
  // ==========================================================================
  // The products are formed from halves of the body (8 bits) and of the
  // channel (6 bits) and summed over four stages, which fill the wait for
  // the leading one of the denominator.
  localparam int unsigned BODY_LOW_W = 8;
  localparam int unsigned H_LOW_W = 6;
  localparam int unsigned BODY_PART_W = BODY_LOW_W + H_LOW_W + 2;
  localparam int unsigned BODY_SPAN_W = BODY_PART_W + H_LOW_W + 2;

  logic signed [BODY_LOW_W:0] body_half[2][2];
  logic signed [   H_LOW_W:0] h_half   [2][2];

  // Halves, component c and half d, low halves unsigned
  assign body_half[0][0] = $signed({1'b0, in_body.re[BODY_LOW_W-1:0]});
  assign body_half[0][1] = (BODY_LOW_W + 1)'($signed(in_body.re[XF_W-1:BODY_LOW_W]));
  assign body_half[1][0] = $signed({1'b0, in_body.im[BODY_LOW_W-1:0]});
  assign body_half[1][1] = (BODY_LOW_W + 1)'($signed(in_body.im[XF_W-1:BODY_LOW_W]));
  assign h_half[0][0]    = $signed({1'b0, in_h_re[H_LOW_W-1:0]});
  assign h_half[0][1]    = (H_LOW_W + 1)'($signed(in_h_re[H_W-1:H_LOW_W]));
  assign h_half[1][0]    = $signed({1'b0, in_h_im[H_LOW_W-1:0]});
  assign h_half[1][1]    = (H_LOW_W + 1)'($signed(in_h_im[H_W-1:H_LOW_W]));

  // Products body[a][d] h[b][g], stored as [a][b][d][g]
  logic signed [BODY_PART_W-1:0] body_prod_r1[2] [2] [2][2];
  logic signed [  BODY_PART_W:0] pair_re_r2  [2] [2];
  logic signed [  BODY_PART_W:0] pair_im_r2  [2] [2];
  logic signed [BODY_SPAN_W-1:0] span_re_r3  [2];
  logic signed [BODY_SPAN_W-1:0] span_im_r3  [2];

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        for (int d = 0; d < 2; d++) begin
          for (int g = 0; g < 2; g++) begin
            if (in_valid) begin
              body_prod_r1[a][b][d][g] <= BODY_PART_W'(body_half[a][d]) *
                  BODY_PART_W'(h_half[b][g]);
            end
          end
        end
      end
    end
  end

  // Sums of equal weight, then the body halves at their own weights. A
  // multiply-by-H pass takes the same products with the signs of Y H.
  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      for (int g = 0; g < 2; g++) begin
        if (valid_r[1]) begin
          if (mul_h) begin
            pair_re_r2[d][g] <= (BODY_PART_W + 1)'(body_prod_r1[0][0][d][g]) -
                (BODY_PART_W + 1)'(body_prod_r1[1][1][d][g]);
            pair_im_r2[d][g] <= (BODY_PART_W + 1)'(body_prod_r1[1][0][d][g]) +
                (BODY_PART_W + 1)'(body_prod_r1[0][1][d][g]);
          end else begin
            pair_re_r2[d][g] <= (BODY_PART_W + 1)'(body_prod_r1[0][0][d][g]) +
                (BODY_PART_W + 1)'(body_prod_r1[1][1][d][g]);
            pair_im_r2[d][g] <= (BODY_PART_W + 1)'(body_prod_r1[1][0][d][g]) -
                (BODY_PART_W + 1)'(body_prod_r1[0][1][d][g]);
          end
        end
      end
      if (valid_r[2]) begin
        span_re_r3[d] <= BODY_SPAN_W'(pair_re_r2[d][0]) +
            (BODY_SPAN_W'(pair_re_r2[d][1]) <<< H_LOW_W);
        span_im_r3[d] <= BODY_SPAN_W'(pair_im_r2[d][0]) +
            (BODY_SPAN_W'(pair_im_r2[d][1]) <<< H_LOW_W);
      end
    end
  end

  // ==========================================================================
  // Reciprocal of the denominator
  // ==========================================================================
  logic               lead_valid;
  logic [ LEAD_W-1:0] denom_lead;
  logic               recip_valid;
  logic [RECIP_W-1:0] recip;
  logic               denom_zero;

  dld_eq_recip #(
      .D_W(D_W)
  ) u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_r[3]),
      .d         (denom_r4),
      .lead_valid(lead_valid),
      .lead      (denom_lead),
      .out_valid (recip_valid),
      .recip     (recip),
      .zero      (denom_zero)
  );

  // ==========================================================================
  // CSI from channel power over noise, in 3 dB steps
  // ==========================================================================
  logic        [ CSI_W-1:0] csi_r5;
  logic signed [LEAD_W+1:0] csi_diff;

  assign csi_diff = $signed({2'b00, power_lead_r4}) - $signed({2'b00, noise_lead});

  always_ff @(posedge clk) begin
    if (valid_r[3]) begin
      if (power_zero_r4) begin
        csi_r5 <= '0;
      end else if (noise_zero || csi_diff > $signed((LEAD_W + 2)'(CSI_MAX))) begin
        csi_r5 <= CSI_W'(CSI_MAX);
      end else if (csi_diff < 0) begin
        csi_r5 <= '0;
      end else begin
        csi_r5 <= CSI_W'(csi_diff);
      end
    end
  end

  // ==========================================================================
  // Exponent fold and prescale
  // ==========================================================================
  logic signed [PROD_W-1:0] cross_re_r5;
  logic signed [PROD_W-1:0] cross_im_r5;
  logic signed [PROD_W-1:0] cross_re_r6;
  logic signed [PROD_W-1:0] cross_im_r6;
  logic                     left_r6;
  logic        [       1:0] coarse_r6;
  logic        [       2:0] fine_r6;
  logic signed [ SHIFT_W:0] shift_sum;
  logic        [       4:0] amount;

  always_ff @(posedge clk) begin
    if (valid_r[3]) begin
      cross_re_r5 <= PROD_W'(span_re_r3[0]) + (PROD_W'(span_re_r3[1]) <<< BODY_LOW_W);
      cross_im_r5 <= PROD_W'(span_im_r3[0]) + (PROD_W'(span_im_r3[1]) <<< BODY_LOW_W);
    end
  end

  assign shift_sum = (SHIFT_W + 1)'(exp_offset) - $signed({4'b0000, denom_lead});

  // The clamped shift is kept as a direction, a multiple of eight and a
  // remainder so that each shift stage is short.
  always_comb begin
    if (shift_sum > $signed((SHIFT_W + 1)'(LEFT_LIMIT))) begin
      amount = 5'(LEFT_LIMIT);
    end else if (shift_sum >= 0) begin
      amount = 5'(shift_sum);
    end else if (shift_sum < -$signed((SHIFT_W + 1)'(RIGHT_LIMIT))) begin
      amount = 5'(RIGHT_LIMIT);
    end else begin
      amount = 5'(-shift_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (lead_valid) begin
      cross_re_r6 <= cross_re_r5;
      cross_im_r6 <= cross_im_r5;
      left_r6     <= (shift_sum >= 0);
      coarse_r6   <= amount[4:3];
      fine_r6     <= amount[2:0];
    end
  end

  localparam int unsigned WIDE_W = PROD_W + LEFT_LIMIT;

  function automatic logic signed [SCALED_W-1:0] saturate_scaled(
      input logic signed [WIDE_W-1:0] wide);
    logic signed [WIDE_W-1:0] limit;
    limit = WIDE_W'(2 ** (SCALED_W - 1) - 1);
    if (wide > limit) begin
      saturate_scaled = SCALED_W'(limit);
    end else if (wide < -limit - 1) begin
      saturate_scaled = SCALED_W'(-limit - 1);
    end else begin
      saturate_scaled = SCALED_W'(wide);
    end
  endfunction

  // Coarse shift, fine shift, then saturation
  logic signed [WIDE_W-1:0] wide_re_r7;
  logic signed [WIDE_W-1:0] wide_im_r7;
  logic signed [WIDE_W-1:0] wide_re_r8;
  logic signed [WIDE_W-1:0] wide_im_r8;
  logic                     left_r7;
  logic        [       2:0] fine_r7;

  always_ff @(posedge clk) begin
    if (valid_r[5]) begin
      left_r7 <= left_r6;
      fine_r7 <= fine_r6;
      if (left_r6) begin
        wide_re_r7 <= WIDE_W'(cross_re_r6) <<< {coarse_r6, 3'b000};
        wide_im_r7 <= WIDE_W'(cross_im_r6) <<< {coarse_r6, 3'b000};
      end else begin
        wide_re_r7 <= WIDE_W'(cross_re_r6) >>> {coarse_r6, 3'b000};
        wide_im_r7 <= WIDE_W'(cross_im_r6) >>> {coarse_r6, 3'b000};
      end
    end
    if (valid_r[6]) begin
      if (left_r7) begin
        wide_re_r8 <= wide_re_r7 <<< fine_r7;
        wide_im_r8 <= wide_im_r7 <<< fine_r7;
      end else begin
        wide_re_r8 <= wide_re_r7 >>> fine_r7;
        wide_im_r8 <= wide_im_r7 >>> fine_r7;
      end
    end
  end

  localparam int unsigned SCALED_DELAY = 3;

  logic signed [SCALED_W-1:0] scaled_re[SCALED_DELAY+1];
  logic signed [SCALED_W-1:0] scaled_im[SCALED_DELAY+1];

  always_ff @(posedge clk) begin
    if (valid_r[7]) begin
      scaled_re[0] <= saturate_scaled(wide_re_r8);
      scaled_im[0] <= saturate_scaled(wide_im_r8);
    end
    for (int s = 1; s <= SCALED_DELAY; s++) begin
      if (valid_r[7+s]) begin
        scaled_re[s] <= scaled_re[s-1];
        scaled_im[s] <= scaled_im[s-1];
      end
    end
  end

  // ==========================================================================
  // DFT gain
  // ==========================================================================
  // The body transform carries sqrt(3,780) = 2^6 / 1.040926 more gain than
  // the CFR. The power of two is in the exponent bias, and the reciprocal
  // takes the rest as 1,066 / 1,024.
  localparam int unsigned GAIN_NUM = 1066;
  localparam int unsigned GAIN_SHIFT = 10;

  logic                        gain_valid;
  logic [         RECIP_W-1:0] recip_gain;
  logic [RECIP_W+GAIN_SHIFT:0] recip_product;

  assign recip_product = (RECIP_W + GAIN_SHIFT + 1)'(recip) * (RECIP_W + GAIN_SHIFT + 1)'(GAIN_NUM);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_valid <= 1'b0;
    end else begin
      gain_valid <= recip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      recip_gain <= recip_product[GAIN_SHIFT+:RECIP_W];
    end
  end

  logic unused_ok;
  assign unused_ok = ^{recip_product[GAIN_SHIFT-1:0], recip_product[RECIP_W+GAIN_SHIFT]};

  // ==========================================================================
  // Scaled product times reciprocal
  // ==========================================================================
  // The product is formed from halves of the scaled value (9 bits) and of
  // the gain (6 bits). The low scaled half is summed with the rounding
  // constant and the high half at its own weight, so that the rounding stage
  // adds the two with a chain of about 23 bits.
  localparam int unsigned OUT_LOW_W = 9;
  localparam int unsigned GAIN_LOW_W = 6;
  localparam int unsigned OUT_PART_W = OUT_LOW_W + GAIN_LOW_W + 2;
  localparam int unsigned OUT_HALF_W = OUT_PART_W + GAIN_LOW_W + 2;

  logic signed [OUT_LOW_W:0] out_in_half[2][2];
  logic signed [GAIN_LOW_W:0] gain_half[2];
  logic signed [OUT_PART_W-1:0] out_part[2][2][2];
  logic signed [OUT_HALF_W-1:0] out_half[2][2];

  // Halves, component c and half d, low halves unsigned
  for (genvar d = 0; d < 2; d++) begin : g_gain_half
    assign gain_half[d] = $signed({1'b0, recip_gain[d*GAIN_LOW_W+:GAIN_LOW_W]});
  end

  assign out_in_half[0][0] = $signed({1'b0, scaled_re[SCALED_DELAY][OUT_LOW_W-1:0]});
  assign out_in_half[0][1] = (OUT_LOW_W + 1)'($signed(
      scaled_re[SCALED_DELAY][SCALED_W-1:OUT_LOW_W]
  ));
  assign out_in_half[1][0] = $signed({1'b0, scaled_im[SCALED_DELAY][OUT_LOW_W-1:0]});
  assign out_in_half[1][1] = (OUT_LOW_W + 1)'($signed(
      scaled_im[SCALED_DELAY][SCALED_W-1:OUT_LOW_W]
  ));

  // Products of halves, component c, scaled half d and gain half g, then
  // the sums of equal scaled half
  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int d = 0; d < 2; d++) begin
        for (int g = 0; g < 2; g++) begin
          if (gain_valid) begin
            out_part[c][d][g] <= OUT_PART_W'(out_in_half[c][d]) * OUT_PART_W'(gain_half[g]);
          end
        end
      end
    end
    if (valid_r[12]) begin
      for (int c = 0; c < 2; c++) begin
        out_half[c][0] <= OUT_HALF_W'(out_part[c][0][0]) +
            (OUT_HALF_W'(out_part[c][0][1]) <<< GAIN_LOW_W) + OUT_HALF_W'(2 ** (ROUND_BITS - 1));
        out_half[c][1] <= OUT_HALF_W'(out_part[c][1][0]) +
            (OUT_HALF_W'(out_part[c][1][1]) <<< GAIN_LOW_W);
      end
    end
  end

  // ==========================================================================
  // Round, saturate and align flags
  // ==========================================================================
  localparam int unsigned CSI_DELAY = 9;

  logic [CSI_W-1:0] csi_pipe [1:CSI_DELAY];
  logic             zero_pipe[          3];

  always_ff @(posedge clk) begin
    if (valid_r[4]) begin
      csi_pipe[1] <= csi_r5;
    end
    for (int s = 2; s <= CSI_DELAY; s++) begin
      if (valid_r[3+s]) begin
        csi_pipe[s] <= csi_pipe[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      zero_pipe[0] <= denom_zero;
    end
    if (valid_r[11]) begin
      zero_pipe[1] <= zero_pipe[0];
    end
    if (valid_r[12]) begin
      zero_pipe[2] <= zero_pipe[1];
    end
  end

  // The product plus the rounding constant is out_half[c][0] +
  // 2^9 out_half[c][1], with out_half[c][0] not negative.
  function automatic logic signed [XF_W-1:0] round_saturate(
      input logic signed [OUT_HALF_W-1:0] low, input logic signed [OUT_HALF_W-1:0] high,
      input int unsigned bits);
    logic signed [OUT_HALF_W:0] total;
    logic signed [OUT_HALF_W:0] shifted;
    logic signed [OUT_HALF_W:0] limit;
    logic signed [OUT_HALF_W:0] lowest;
    total   = (OUT_HALF_W + 1)'(low >>> OUT_LOW_W) + (OUT_HALF_W + 1)'(high);
    shifted = total >>> (ROUND_BITS - OUT_LOW_W);
    limit   = (OUT_HALF_W + 1)'(2 ** (bits - 1) - 1);
    lowest  = -(OUT_HALF_W + 1)'(2 ** (bits - 1));
    if (shifted > limit) begin
      round_saturate = XF_W'(limit);
    end else if (shifted < lowest) begin
      round_saturate = XF_W'(lowest);
    end else begin
      round_saturate = XF_W'(shifted);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (valid_r[13]) begin
      out_sym.re <= zero_pipe[2] ? '0 : SYM_IQ_W'(round_saturate(
          out_half[0][0], out_half[0][1], SYM_IQ_W
      ));
      out_sym.im <= zero_pipe[2] ? '0 : SYM_IQ_W'(round_saturate(
          out_half[1][0], out_half[1][1], SYM_IQ_W
      ));
      out_sym.csi <= csi_pipe[CSI_DELAY];
      out_wide.re <= zero_pipe[2] ? '0 : round_saturate(out_half[0][0], out_half[0][1], XF_W);
      out_wide.im <= zero_pipe[2] ? '0 : round_saturate(out_half[1][0], out_half[1][1], XF_W);
    end
  end

  assign out_cross_re    = cross_re_r6;
  assign out_cross_im    = cross_im_r6;
  assign out_valid       = valid_r[LATENCY];
  assign out_denom_lead  = denom_lead;
  assign out_recip_valid = recip_valid;
  assign out_recip       = recip;

endmodule
