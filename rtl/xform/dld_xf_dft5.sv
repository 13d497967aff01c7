// ============================================================================
// dld_xf_dft5.sv : five-point Winograd kernel
// ============================================================================

module dld_xf_dft5
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [5],
    output logic         out_valid,
    output dld_xf_wide_t out_data [5]
);

  localparam int unsigned PRODUCTS = 5;
  localparam int unsigned PROD_A = 0;
  localparam int unsigned PROD_B = 1;
  localparam int unsigned PROD_SD = 2;
  localparam int unsigned PROD_S2 = 3;
  localparam int unsigned PROD_SS = 4;

  logic [6:0] valid_pipe;

  dld_xf_wide_t first_s1;
  dld_xf_wide_t sum1_s1;
  dld_xf_wide_t sum2_s1;
  dld_xf_wide_t diff1_s1;
  dld_xf_wide_t diff2_s1;

  dld_xf_wide_t first_s2;
  dld_xf_wide_t factor_s2[PRODUCTS];

  dld_xf_wide_t dc_s3;

  dld_xf_wide_t dc_s4;
  dld_xf_wide_t rounded_s4[PRODUCTS];

  dld_xf_wide_t dc_s5;
  dld_xf_wide_t common_s5;
  dld_xf_wide_t half_s5;
  dld_xf_wide_t odd1_s5;
  dld_xf_wide_t odd2_s5;

  dld_xf_wide_t dc_s6;
  dld_xf_wide_t even1_s6;
  dld_xf_wide_t even2_s6;
  dld_xf_wide_t odd1_s6;
  dld_xf_wide_t odd2_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[5:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[6];

  // ==========================================================================
  // Stages 1 and 2: pair sums, then product operands
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_s1    <= in_data[0];
      sum1_s1.re  <= in_data[1].re + in_data[4].re;
      sum1_s1.im  <= in_data[1].im + in_data[4].im;
      sum2_s1.re  <= in_data[2].re + in_data[3].re;
      sum2_s1.im  <= in_data[2].im + in_data[3].im;
      diff1_s1.re <= in_data[1].re - in_data[4].re;
      diff1_s1.im <= in_data[1].im - in_data[4].im;
      diff2_s1.re <= in_data[2].re - in_data[3].re;
      diff2_s1.im <= in_data[2].im - in_data[3].im;
    end
    if (valid_pipe[0]) begin
      first_s2              <= first_s1;
      factor_s2[PROD_A].re  <= sum1_s1.re + sum2_s1.re;
      factor_s2[PROD_A].im  <= sum1_s1.im + sum2_s1.im;
      factor_s2[PROD_B].re  <= sum1_s1.re - sum2_s1.re;
      factor_s2[PROD_B].im  <= sum1_s1.im - sum2_s1.im;
      factor_s2[PROD_SD]    <= diff1_s1;
      factor_s2[PROD_S2].re <= diff1_s1.re + diff2_s1.re;
      factor_s2[PROD_S2].im <= diff1_s1.im + diff2_s1.im;
      factor_s2[PROD_SS]    <= diff2_s1;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: constant products, then rounding
  // ==========================================================================
  // x0 + rc(v, W5_A) equals (x0 + v) + rc(v, W5_A - 1.0) exactly, so the
  // DC sum takes the place of x0 and x0 needs no delay to stage 5
  function automatic logic signed [COEF_W-1:0] constant_of(int index);
    case (index)
      PROD_A:  return COEF_W'(int'(dld_xf_const_pkg::W5_A) - (1 << COEF_FRAC));
      PROD_B:  return dld_xf_const_pkg::W5_B;
      PROD_SD: return dld_xf_const_pkg::W5_SD;
      PROD_S2: return dld_xf_const_pkg::W5_S2;
      default: return dld_xf_const_pkg::W5_SS;
    endcase
  endfunction

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    localparam logic signed [COEF_W-1:0] Coef = constant_of(p);

    dld_xf_cmul #(
        .COEF(Coef)
    ) u_re (
        .clk      (clk),
        .first_en (valid_pipe[1]),
        .second_en(valid_pipe[2]),
        .value    (factor_s2[p].re),
        .result   (rounded_s4[p].re)
    );

    dld_xf_cmul #(
        .COEF(Coef)
    ) u_im (
        .clk      (clk),
        .first_en (valid_pipe[1]),
        .second_en(valid_pipe[2]),
        .value    (factor_s2[p].im),
        .result   (rounded_s4[p].im)
    );
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      dc_s3.re <= first_s2.re + factor_s2[PROD_A].re;
      dc_s3.im <= first_s2.im + factor_s2[PROD_A].im;
    end
    if (valid_pipe[2]) begin
      dc_s4 <= dc_s3;
    end
  end

  // ==========================================================================
  // Stages 5 and 6: cosine and sine halves
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      dc_s5        <= dc_s4;
      common_s5.re <= dc_s4.re + rounded_s4[PROD_A].re;
      common_s5.im <= dc_s4.im + rounded_s4[PROD_A].im;
      half_s5      <= rounded_s4[PROD_B];
      odd1_s5.re   <= rounded_s4[PROD_SD].re + rounded_s4[PROD_S2].re;
      odd1_s5.im   <= rounded_s4[PROD_SD].im + rounded_s4[PROD_S2].im;
      odd2_s5.re   <= rounded_s4[PROD_S2].re - rounded_s4[PROD_SS].re;
      odd2_s5.im   <= rounded_s4[PROD_S2].im - rounded_s4[PROD_SS].im;
    end
    if (valid_pipe[4]) begin
      dc_s6       <= dc_s5;
      even1_s6.re <= common_s5.re + half_s5.re;
      even1_s6.im <= common_s5.im + half_s5.im;
      even2_s6.re <= common_s5.re - half_s5.re;
      even2_s6.im <= common_s5.im - half_s5.im;
      odd1_s6     <= odd1_s5;
      odd2_s6     <= odd2_s5;
    end
  end

  // ==========================================================================
  // Stage 7: mirrored outputs
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      out_data[0]    <= dc_s6;
      out_data[1].re <= even1_s6.re + odd1_s6.im;
      out_data[1].im <= even1_s6.im - odd1_s6.re;
      out_data[4].re <= even1_s6.re - odd1_s6.im;
      out_data[4].im <= even1_s6.im + odd1_s6.re;
      out_data[2].re <= even2_s6.re + odd2_s6.im;
      out_data[2].im <= even2_s6.im - odd2_s6.re;
      out_data[3].re <= even2_s6.re - odd2_s6.im;
      out_data[3].im <= even2_s6.im + odd2_s6.re;
    end
  end

endmodule
