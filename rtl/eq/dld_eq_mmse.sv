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

    // Frame constants
    input logic        [  POW_W-1:0] noise_mant,
    input logic        [ LEAD_W-1:0] noise_lead,
    input logic                      noise_zero,
    input logic signed [SHIFT_W-1:0] exp_offset,

    // Carrier in
    input logic                  in_valid,
    input dld_cplx16_t           in_body,
    input logic signed [H_W-1:0] in_h_re,
    input logic signed [H_W-1:0] in_h_im,

    // Equalized symbol out
    output logic     out_valid,
    output dld_sym_t out_sym
);

  localparam int unsigned LATENCY = 14;
  localparam int signed LEFT_LIMIT = SCALED_W;
  localparam int signed RIGHT_LIMIT = PROD_W + 2;
  localparam int unsigned ROUND_BITS = 14;
  localparam int unsigned OUT_P_W = SCALED_W + RECIP_W + 1;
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
  logic signed [XF_W+H_W-1:0] prod_re_re;
  logic signed [XF_W+H_W-1:0] prod_im_im;
  logic signed [XF_W+H_W-1:0] prod_im_re;
  logic signed [XF_W+H_W-1:0] prod_re_im;
  logic signed [  PROD_W-1:0] cross_re_r4;
  logic signed [  PROD_W-1:0] cross_im_r4;

  dld_eq_mul #(
      .A_W(XF_W),
      .B_W(H_W)
  ) u_mul_re_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .a       (in_body.re),
      .b       (in_h_re),
      .product (prod_re_re)
  );

  dld_eq_mul #(
      .A_W(XF_W),
      .B_W(H_W)
  ) u_mul_im_im (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .a       (in_body.im),
      .b       (in_h_im),
      .product (prod_im_im)
  );

  dld_eq_mul #(
      .A_W(XF_W),
      .B_W(H_W)
  ) u_mul_im_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .a       (in_body.im),
      .b       (in_h_re),
      .product (prod_im_re)
  );

  dld_eq_mul #(
      .A_W(XF_W),
      .B_W(H_W)
  ) u_mul_re_im (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .a       (in_body.re),
      .b       (in_h_im),
      .product (prod_re_im)
  );

  always_ff @(posedge clk) begin
    if (valid_r[2]) begin
      cross_re_r4 <= PROD_W'(prod_re_re) + PROD_W'(prod_im_im);
      cross_im_r4 <= PROD_W'(prod_im_re) - PROD_W'(prod_re_im);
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
      cross_re_r5 <= cross_re_r4;
      cross_im_r5 <= cross_im_r4;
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
  logic signed [OUT_P_W-1:0] out_re_prod;
  logic signed [OUT_P_W-1:0] out_im_prod;

  dld_eq_mul #(
      .A_W(SCALED_W),
      .B_W(RECIP_W + 1)
  ) u_mul_out_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(gain_valid),
      .a       (scaled_re[SCALED_DELAY]),
      .b       ($signed({1'b0, recip_gain})),
      .product (out_re_prod)
  );

  dld_eq_mul #(
      .A_W(SCALED_W),
      .B_W(RECIP_W + 1)
  ) u_mul_out_im (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(gain_valid),
      .a       (scaled_im[SCALED_DELAY]),
      .b       ($signed({1'b0, recip_gain})),
      .product (out_im_prod)
  );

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

  function automatic logic signed [SYM_IQ_W-1:0] round_saturate(
      input logic signed [OUT_P_W-1:0] value);
    logic signed [OUT_P_W-1:0] shifted;
    logic signed [OUT_P_W-1:0] limit;
    shifted = (value + OUT_P_W'(2 ** (ROUND_BITS - 1))) >>> ROUND_BITS;
    limit   = OUT_P_W'(2 ** (SYM_IQ_W - 1) - 1);
    if (shifted > limit) begin
      round_saturate = SYM_IQ_W'(limit);
    end else if (shifted < -limit - 1) begin
      round_saturate = SYM_IQ_W'(-limit - 1);
    end else begin
      round_saturate = SYM_IQ_W'(shifted);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (valid_r[13]) begin
      out_sym.re  <= zero_pipe[2] ? '0 : round_saturate(out_re_prod);
      out_sym.im  <= zero_pipe[2] ? '0 : round_saturate(out_im_prod);
      out_sym.csi <= csi_pipe[CSI_DELAY];
    end
  end

  assign out_valid = valid_r[LATENCY];

endmodule
